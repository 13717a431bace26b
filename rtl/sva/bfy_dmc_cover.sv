// Butterfly-DMC cover points

module bfy_dmc_cover
  import bfy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // APB
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    // AXI, one bit or field per requestor
    input logic [NUM_REQ-1:0]                  axi_awvalid,
    input logic [NUM_REQ-1:0]                  axi_awready,
    input logic [NUM_REQ-1:0][  AXI_LEN_W-1:0] axi_awlen,
    input logic [NUM_REQ-1:0][ AXI_SIZE_W-1:0] axi_awsize,
    input logic [NUM_REQ-1:0][AXI_BURST_W-1:0] axi_awburst,
    input logic [NUM_REQ-1:0]                  axi_awlock,
    input logic [NUM_REQ-1:0]                  axi_wvalid,
    input logic [NUM_REQ-1:0]                  axi_wready,
    input logic [NUM_REQ-1:0]                  axi_wlast,
    input logic [NUM_REQ-1:0]                  axi_bvalid,
    input logic [NUM_REQ-1:0]                  axi_bready,
    input logic [NUM_REQ-1:0][ AXI_RESP_W-1:0] axi_bresp,
    input logic [NUM_REQ-1:0]                  axi_arvalid,
    input logic [NUM_REQ-1:0]                  axi_arready,
    input logic [NUM_REQ-1:0][  AXI_LEN_W-1:0] axi_arlen,
    input logic [NUM_REQ-1:0][ AXI_SIZE_W-1:0] axi_arsize,
    input logic [NUM_REQ-1:0][AXI_BURST_W-1:0] axi_arburst,
    input logic [NUM_REQ-1:0]                  axi_arlock,
    input logic [NUM_REQ-1:0]                  axi_rvalid,
    input logic [NUM_REQ-1:0]                  axi_rready,
    input logic [NUM_REQ-1:0]                  axi_rlast,
    input logic [NUM_REQ-1:0][ AXI_RESP_W-1:0] axi_rresp,

    // DFI
    input logic [NUM_PHASE-1:0] dfi_wrdata_en,
    input logic [NUM_PHASE-1:0] dfi_rddata_en,
    input logic [NUM_PHASE-1:0] dfi_rddata_valid,
    input logic                 dfi_init_start,
    input logic                 dfi_train_start,
    input logic                 dfi_train_done,
    input logic                 irq,

    // issue bus, aligned with the DFI command pins
    input bfy_issue_t [NUM_PHASE-1:0] sched_issue
);

  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned CLOCK_W = CYCLE_W + PHASE_W;
  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned STALL_CYCLES = 1000;
  localparam int unsigned STALL_W = $clog2(STALL_CYCLES + 1);
  localparam int unsigned OUT_W = $clog2(PORT_RD_OUTSTANDING + 1);
  localparam int unsigned BUSY_PORTS_MIN = 4;
  localparam int unsigned REFI_ACC_W = T_REFI_W + 2;
  localparam int unsigned CMD_COUNT_W = $clog2(NUM_PHASE + 1);

  // Read data is expected tphy_rdlat clocks after dfi_rddata_en. The history
  // covers the largest tphy_rdlat the register field holds.
  localparam int unsigned RDLAT_MAX = 63;
  localparam int unsigned EN_HIST_W = RDLAT_MAX + NUM_PHASE;

  typedef logic [CLOCK_W-1:0] clock_t;

  // Simulation starts from random state, so nothing counts before the first
  // reset of each domain. These flags, and the flags that must hold their
  // value across a reset, are the only ones with an initial value.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  logic apb_armed_q = 1'b0;
  logic traffic_before_reset_q = 1'b0;
  logic core_in_reset_q = 1'b1;
  logic apb_waiting_q = 1'b0;
  logic apb_in_reset_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  logic core_off;
  logic apb_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_armed_q <= 1'b1;
    end
  end

  assign core_off = !rst_n || !armed_q;
  assign apb_off = !presetn || !apb_armed_q;

  // shadow the timing registers from accepted APB writes

  typedef struct packed {
    logic [T_SHORT_W-1:0] cwl;
    logic [T_SHORT_W-1:0] t_rrd_s;
    logic [T_SHORT_W-1:0] t_rrd_l;
    logic [T_SHORT_W-1:0] t_faw;
    logic [T_SHORT_W-1:0] t_ccd_s;
    logic [T_SHORT_W-1:0] t_ccd_l;
    logic [T_SHORT_W-1:0] t_wtr_s;
    logic [T_SHORT_W-1:0] t_wtr_l;
    logic [T_SHORT_W-1:0] t_rtw;
    logic [T_LONG_W-1:0]  t_rfc;
    logic [T_REFI_W-1:0]  t_refi;
    logic [5:0]           tphy_rdlat;
  } shadow_t;

  localparam shadow_t SHADOW_RESET = '{
      cwl: TIMING_RESET.cwl,
      t_rrd_s: TIMING_RESET.t_rrd_s,
      t_rrd_l: TIMING_RESET.t_rrd_l,
      t_faw: TIMING_RESET.t_faw,
      t_ccd_s: TIMING_RESET.t_ccd_s,
      t_ccd_l: TIMING_RESET.t_ccd_l,
      t_wtr_s: TIMING_RESET.t_wtr_s,
      t_wtr_l: TIMING_RESET.t_wtr_l,
      t_rtw: TIMING_RESET.t_rtw,
      t_rfc: TIMING_RESET.t_rfc,
      t_refi: TIMING_RESET.t_refi,
      tphy_rdlat: DFI_TIMING_RESET.tphy_rdlat
  };

  localparam logic [APB_ADDR_W-1:0] REG_TPHY_RDLAT = REG_DFI_BASE + 12'h00C;

  shadow_t timing_q;
  logic apb_write_ok;
  logic apb_timing_write;
  logic [APB_ADDR_W-3:0] timing_index;
  logic [T_SHORT_W-1:0] wdata_short;

  assign apb_write_ok = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;
  assign timing_index = apb_paddr[APB_ADDR_W-1:2] - REG_TIMING_BASE[APB_ADDR_W-1:2];
  assign apb_timing_write = apb_write_ok && (apb_paddr >= REG_TIMING_BASE) &&
      (apb_paddr < REG_DFI_BASE);
  assign wdata_short = apb_pwdata[T_SHORT_W-1:0];

  // Reset with the core, because a core reset returns the configuration to its
  // reset values.
  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= SHADOW_RESET;
    end else begin
      if (apb_timing_write) begin
        case (timing_index)
          (APB_ADDR_W - 2)'(TREG_CWL): timing_q.cwl <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_RRD_S): timing_q.t_rrd_s <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_RRD_L): timing_q.t_rrd_l <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_FAW): timing_q.t_faw <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_CCD_S): timing_q.t_ccd_s <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_CCD_L): timing_q.t_ccd_l <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_WTR_S): timing_q.t_wtr_s <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_WTR_L): timing_q.t_wtr_l <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_RTW): timing_q.t_rtw <= wdata_short;
          (APB_ADDR_W - 2)'(TREG_RFC): timing_q.t_rfc <= apb_pwdata[T_LONG_W-1:0];
          (APB_ADDR_W - 2)'(TREG_REFI): timing_q.t_refi <= apb_pwdata[T_REFI_W-1:0];
          default: ;
        endcase
      end
      if (apb_write_ok && (apb_paddr == REG_TPHY_RDLAT)) begin
        timing_q.tphy_rdlat <= apb_pwdata[5:0];
      end
    end
  end

  // decode the issue bus

  logic [CYCLE_W-1:0] cycle_q;
  logic [CMD_COUNT_W-1:0] cmd_count;
  logic act_now;
  logic [PHASE_W-1:0] act_phase;
  logic [BG_W-1:0] act_bg;
  logic [REQ_W-1:0] act_req;
  logic col_now;
  logic col_write;
  logic [PHASE_W-1:0] col_phase;
  logic [BG_W-1:0] col_bg;
  logic [NUM_PHASE-1:0] is_act;
  logic [NUM_PHASE-1:0] is_rd;
  logic [NUM_PHASE-1:0] is_wr;
  logic [NUM_PHASE-1:0] is_pre;
  logic prea_now;
  logic ref_now;
  logic mrs_now;
  logic zqcl_now;
  logic [NUM_REQ-1:0] wr_of_req;

  always_comb begin
    cmd_count = '0;
    act_now = 1'b0;
    act_phase = '0;
    act_bg = '0;
    act_req = '0;
    col_now = 1'b0;
    col_write = 1'b0;
    col_phase = '0;
    col_bg = '0;
    wr_of_req = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      is_act[p] = sched_issue[p].valid && (sched_issue[p].cmd == CMD_ACT);
      is_rd[p] = sched_issue[p].valid && (sched_issue[p].cmd == CMD_RD);
      is_wr[p] = sched_issue[p].valid && (sched_issue[p].cmd == CMD_WR);
      is_pre[p] = sched_issue[p].valid && (sched_issue[p].cmd == CMD_PRE);
      if (sched_issue[p].valid) begin
        cmd_count = cmd_count + 1'b1;
      end
      if (is_act[p]) begin
        act_now = 1'b1;
        act_phase = PHASE_W'(p);
        act_bg = sched_issue[p].bank[BANK_W-1:BA_W];
        act_req = sched_issue[p].req;
      end
      if (is_rd[p] || is_wr[p]) begin
        col_now = 1'b1;
        col_write = is_wr[p];
        col_phase = PHASE_W'(p);
        col_bg = sched_issue[p].bank[BANK_W-1:BA_W];
      end
      if (is_wr[p]) begin
        wr_of_req[sched_issue[p].req] = 1'b1;
      end
    end
    prea_now = sched_issue[0].valid && (sched_issue[0].cmd == CMD_PREA);
    ref_now = sched_issue[0].valid && (sched_issue[0].cmd == CMD_REF);
    mrs_now = sched_issue[0].valid && (sched_issue[0].cmd == CMD_MRS);
    zqcl_now = sched_issue[0].valid && (sched_issue[0].cmd == CMD_ZQCL);
  end

  // keep the last ACTs, column command and REF

  clock_t act_clock;
  clock_t col_clock;
  clock_t [FAW_DEPTH-1:0] act_hist_q;
  logic [FAW_DEPTH-2:0][REQ_W-1:0] act_req_hist_q;
  logic [FAW_DEPTH-1:0] act_hist_valid_q;
  logic [BG_W-1:0] act_bg_q;
  clock_t col_clock_q;
  logic col_valid_q;
  logic col_write_q;
  logic [BG_W-1:0] col_bg_q;
  clock_t ref_clock_q;
  logic ref_open_q;
  clock_t act_gap;
  clock_t faw_span;
  clock_t faw_limit_gap;
  clock_t col_gap;
  clock_t rfc_gap;
  logic four_requestors;

  assign act_clock = {cycle_q, act_phase};
  assign col_clock = {cycle_q, col_phase};
  assign act_gap = act_clock - act_hist_q[0];
  assign faw_span = act_clock - act_hist_q[2];
  assign faw_limit_gap = act_clock - act_hist_q[3];
  assign col_gap = col_clock - col_clock_q;
  assign rfc_gap = act_clock - ref_clock_q;
  assign four_requestors = (act_req != act_req_hist_q[0]) && (act_req != act_req_hist_q[1]) &&
      (act_req != act_req_hist_q[2]) && (act_req_hist_q[0] != act_req_hist_q[1]) &&
      (act_req_hist_q[0] != act_req_hist_q[2]) && (act_req_hist_q[1] != act_req_hist_q[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      act_hist_q <= '0;
      act_req_hist_q <= '0;
      act_hist_valid_q <= '0;
      act_bg_q <= '0;
      col_clock_q <= '0;
      col_valid_q <= 1'b0;
      col_write_q <= 1'b0;
      col_bg_q <= '0;
      ref_clock_q <= '0;
      ref_open_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (act_now) begin
        for (int unsigned i = FAW_DEPTH - 1; i > 0; i--) begin
          act_hist_q[i] <= act_hist_q[i-1];
        end
        for (int unsigned i = FAW_DEPTH - 2; i > 0; i--) begin
          act_req_hist_q[i] <= act_req_hist_q[i-1];
        end
        act_hist_q[0] <= act_clock;
        act_req_hist_q[0] <= act_req;
        act_hist_valid_q <= {act_hist_valid_q[FAW_DEPTH-2:0], 1'b1};
        act_bg_q <= act_bg;
      end
      if (col_now) begin
        col_clock_q <= col_clock;
        col_valid_q <= 1'b1;
        col_write_q <= col_write;
        col_bg_q <= col_bg;
      end
      if (ref_now) begin
        ref_clock_q <= {cycle_q, PHASE_W'(0)};
        ref_open_q <= 1'b1;
      end else if (act_now) begin
        ref_open_q <= 1'b0;
      end
    end
  end

  // follow the refresh schedule from T0

  logic running_q;
  logic init_seen_q;
  logic [REFI_ACC_W-1:0] refi_left_q;
  logic due;
  logic ref_pending_q;
  logic hold_column_q;
  logic [NUM_REQ-1:0][2:0] wlast_pipe_q;
  logic [NUM_REQ-1:0] write_waiting_q;
  logic [NUM_REQ-1:0] waiting_at_due_q;
  logic [NUM_REQ-1:0] crossed_ref_q;
  logic [NUM_REQ-1:0] wlast_hs;

  assign due = running_q && (refi_left_q < REFI_ACC_W'(NUM_PHASE));
  assign wlast_hs = axi_wvalid & axi_wready & axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      init_seen_q <= 1'b0;
      refi_left_q <= '0;
      ref_pending_q <= 1'b0;
      hold_column_q <= 1'b0;
      wlast_pipe_q <= '0;
      write_waiting_q <= '0;
      waiting_at_due_q <= '0;
      crossed_ref_q <= '0;
    end else begin
      // track T0 and the due cycles
      if (dfi_train_start && dfi_train_done) begin
        running_q <= 1'b1;
        init_seen_q <= 1'b1;
        refi_left_q <= REFI_ACC_W'(timing_q.t_refi) + REFI_ACC_W'(NUM_PHASE - 1);
      end else if (dfi_init_start) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        refi_left_q <= refi_left_q + (due ? REFI_ACC_W'(timing_q.t_refi) : REFI_ACC_W'(0)) -
            REFI_ACC_W'(NUM_PHASE);
      end

      // follow the hold from the due cycle to the REF
      if (due) begin
        ref_pending_q <= 1'b1;
      end else if (ref_now) begin
        ref_pending_q <= 1'b0;
      end
      if (ref_now || prea_now) begin
        hold_column_q <= 1'b0;
      end else if ((ref_pending_q || due) && col_now) begin
        hold_column_q <= 1'b1;
      end

      // follow writes whose data was complete before a due cycle
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        wlast_pipe_q[r] <= {wlast_pipe_q[r][1:0], wlast_hs[r]};
        if (wlast_pipe_q[r][2]) begin
          write_waiting_q[r] <= 1'b1;
        end else if (wr_of_req[r]) begin
          write_waiting_q[r] <= 1'b0;
        end
        if (due && write_waiting_q[r]) begin
          waiting_at_due_q[r] <= 1'b1;
        end else if (wr_of_req[r]) begin
          waiting_at_due_q[r] <= 1'b0;
        end
        if (ref_now && waiting_at_due_q[r]) begin
          crossed_ref_q[r] <= 1'b1;
        end else if (wr_of_req[r]) begin
          crossed_ref_q[r] <= 1'b0;
        end
      end
    end
  end

  // keep the DFI data history

  logic [NUM_PHASE-1:0] rd_valid_q;
  logic [NUM_PHASE-1:0] wr_en_q;
  logic [EN_HIST_W-1:0] en_hist_q;
  logic [EN_HIST_W+NUM_PHASE-1:0] en_line;
  logic [NUM_PHASE-1:0] rd_expected;

  // Bit k of en_line is dfi_rddata_en at clock 4c + 3 - k.
  always_comb begin
    en_line = {en_hist_q, {NUM_PHASE{1'b0}}};
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      en_line[NUM_PHASE-1-p] = dfi_rddata_en[p];
    end
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      rd_expected[p] = en_line[NUM_PHASE-1-p+32'(timing_q.tphy_rdlat)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
      wr_en_q <= '0;
      en_hist_q <= '0;
    end else begin
      rd_valid_q <= dfi_rddata_valid;
      wr_en_q <= dfi_wrdata_en;
      en_hist_q <= en_line[EN_HIST_W-1:0];
    end
  end

  // count outstanding bursts and stalled responses

  logic [NUM_REQ-1:0] ar_hs;
  logic [NUM_REQ-1:0] aw_hs;
  logic [NUM_REQ-1:0] r_hs;
  logic [NUM_REQ-1:0] b_hs;
  logic [NUM_REQ-1:0][OUT_W-1:0] rd_out_q;
  logic [NUM_REQ-1:0][OUT_W-1:0] wr_out_q;
  logic [NUM_REQ-1:0][STALL_W-1:0] r_stall_q;
  logic [NUM_REQ-1:0][STALL_W-1:0] b_stall_q;
  logic [NUM_REQ-1:0] port_busy;
  logic [NUM_REQ-1:0] r_stall_long;
  logic [NUM_REQ-1:0] b_stall_long;
  logic [NUM_REQ-1:0] reads_full;
  logic [NUM_REQ-1:0] writes_full;
  logic [REQ_W:0] busy_ports;

  assign ar_hs = axi_arvalid & axi_arready;
  assign aw_hs = axi_awvalid & axi_awready;
  assign r_hs = axi_rvalid & axi_rready & axi_rlast;
  assign b_hs = axi_bvalid & axi_bready;

  always_comb begin
    busy_ports = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      port_busy[r] = (rd_out_q[r] != '0) || (wr_out_q[r] != '0);
      busy_ports = busy_ports + (REQ_W + 1)'(port_busy[r]);
      reads_full[r] = (rd_out_q[r] == OUT_W'(PORT_RD_OUTSTANDING));
      writes_full[r] = (wr_out_q[r] == OUT_W'(PORT_WR_OUTSTANDING));
      r_stall_long[r] = (r_stall_q[r] == STALL_W'(STALL_CYCLES));
      b_stall_long[r] = (b_stall_q[r] == STALL_W'(STALL_CYCLES));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      r_stall_q <= '0;
      b_stall_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        rd_out_q[r] <= rd_out_q[r] + OUT_W'(ar_hs[r]) - OUT_W'(r_hs[r]);
        wr_out_q[r] <= wr_out_q[r] + OUT_W'(aw_hs[r]) - OUT_W'(b_hs[r]);

        // count a stalled response up to the limit
        if (!(axi_rvalid[r] && !axi_rready[r])) begin
          r_stall_q[r] <= '0;
        end else if (!r_stall_long[r]) begin
          r_stall_q[r] <= r_stall_q[r] + 1'b1;
        end
        if (!(axi_bvalid[r] && !axi_bready[r])) begin
          b_stall_q[r] <= '0;
        end else if (!b_stall_long[r]) begin
          b_stall_q[r] <= b_stall_q[r] + 1'b1;
        end
      end
    end
  end

  // Sample the traffic and the APB state without a reset, so the first edge
  // inside a reset still sees what ran before it.
  always_ff @(posedge clk) begin
    traffic_before_reset_q <= !core_off && (busy_ports >= (REQ_W + 1)'(BUSY_PORTS_MIN));
    core_in_reset_q <= !rst_n;
  end

  always_ff @(posedge pclk) begin
    apb_waiting_q <= !apb_off && apb_psel && !(apb_penable && apb_pready);
    apb_in_reset_q <= !presetn;
  end

  logic [1:0] core_released_q;
  logic [1:0] apb_released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_released_q <= '0;
    end else begin
      core_released_q <= {core_released_q[0], core_in_reset_q};
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_released_q <= '0;
    end else begin
      apb_released_q <= {apb_released_q[0], apb_in_reset_q};
    end
  end

  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq;
    end
  end

  // cover each command kind at each phase

  // Write one statement per phase, because the simulator merges the covers of
  // a generate loop into a single point.
  c_act_p0 : cover property (@(posedge clk) disable iff (core_off) is_act[0]);
  c_act_p1 : cover property (@(posedge clk) disable iff (core_off) is_act[1]);
  c_act_p2 : cover property (@(posedge clk) disable iff (core_off) is_act[2]);
  c_act_p3 : cover property (@(posedge clk) disable iff (core_off) is_act[3]);

  c_rd_p0 : cover property (@(posedge clk) disable iff (core_off) is_rd[0]);
  c_rd_p1 : cover property (@(posedge clk) disable iff (core_off) is_rd[1]);
  c_rd_p2 : cover property (@(posedge clk) disable iff (core_off) is_rd[2]);
  c_rd_p3 : cover property (@(posedge clk) disable iff (core_off) is_rd[3]);

  c_wr_p0 : cover property (@(posedge clk) disable iff (core_off) is_wr[0]);
  c_wr_p1 : cover property (@(posedge clk) disable iff (core_off) is_wr[1]);
  c_wr_p2 : cover property (@(posedge clk) disable iff (core_off) is_wr[2]);
  c_wr_p3 : cover property (@(posedge clk) disable iff (core_off) is_wr[3]);

  c_pre_p0 : cover property (@(posedge clk) disable iff (core_off) is_pre[0]);
  c_pre_p1 : cover property (@(posedge clk) disable iff (core_off) is_pre[1]);
  c_pre_p2 : cover property (@(posedge clk) disable iff (core_off) is_pre[2]);
  c_pre_p3 : cover property (@(posedge clk) disable iff (core_off) is_pre[3]);
  // Maintenance commands are placed at phase 0 only.
  c_prea : cover property (@(posedge clk) disable iff (core_off) prea_now);
  c_ref : cover property (@(posedge clk) disable iff (core_off) ref_now);
  c_mrs : cover property (@(posedge clk) disable iff (core_off) mrs_now);
  c_zqcl : cover property (@(posedge clk) disable iff (core_off) zqcl_now);

  // cover rank timing at its limit

  c_act_rrd_s :
  cover property (@(posedge clk) disable iff (core_off)
      act_now && act_hist_valid_q[0] && (act_bg != act_bg_q) &&
      (act_gap == CLOCK_W'(timing_q.t_rrd_s)));

  c_act_rrd_l :
  cover property (@(posedge clk) disable iff (core_off)
      act_now && act_hist_valid_q[0] && (act_bg == act_bg_q) &&
      (act_gap == CLOCK_W'(timing_q.t_rrd_l)));

  c_four_act_faw :
  cover property (@(posedge clk) disable iff (core_off)
      act_now && act_hist_valid_q[2] && four_requestors &&
      (faw_span < CLOCK_W'(timing_q.t_faw)));

  c_act_at_faw :
  cover property (@(posedge clk) disable iff (core_off)
      act_now && act_hist_valid_q[3] && (faw_limit_gap == CLOCK_W'(timing_q.t_faw)));

  c_rd_wr_rtw :
  cover property (@(posedge clk) disable iff (core_off)
      col_now && col_write && col_valid_q && !col_write_q && (col_bg == col_bg_q) &&
      (col_gap == CLOCK_W'(timing_q.t_rtw)));

  c_wr_rd_wtr_l :
  cover property (@(posedge clk) disable iff (core_off)
      col_now && !col_write && col_valid_q && col_write_q && (col_bg == col_bg_q) &&
      (col_gap == CLOCK_W'(timing_q.cwl) + CLOCK_W'(NUM_PHASE) + CLOCK_W'(timing_q.t_wtr_l)));

  c_wr_rd_wtr_s :
  cover property (@(posedge clk) disable iff (core_off)
      col_now && !col_write && col_valid_q && col_write_q && (col_bg != col_bg_q) &&
      (col_gap == CLOCK_W'(timing_q.cwl) + CLOCK_W'(NUM_PHASE) + CLOCK_W'(timing_q.t_wtr_s)));

  c_col_ccd_l :
  cover property (@(posedge clk) disable iff (core_off)
      col_now && col_valid_q && (col_write == col_write_q) && (col_bg == col_bg_q) &&
      (col_gap == CLOCK_W'(timing_q.t_ccd_l)));

  c_col_ccd_s :
  cover property (@(posedge clk) disable iff (core_off)
      col_now && col_valid_q && (col_write == col_write_q) && (col_bg != col_bg_q) &&
      (col_gap == CLOCK_W'(timing_q.t_ccd_s)));

  c_act_at_trfc :
  cover property (@(posedge clk) disable iff (core_off)
      act_now && ref_open_q && (rfc_gap == CLOCK_W'(timing_q.t_rfc)));

  // cover arbiter and refresh cases

  c_three_cmds :
  cover property (@(posedge clk) disable iff (core_off) cmd_count == 3'd3);

  c_ref_closed_write :
  cover property (@(posedge clk) disable iff (core_off) |(wr_of_req & crossed_ref_q));

  c_prea_after_drain :
  cover property (@(posedge clk) disable iff (core_off) prea_now && ref_pending_q && hold_column_q);

  c_mrs_replay :
  cover property (@(posedge clk) disable iff (core_off) mrs_now && running_q);

  c_reinit :
  cover property (@(posedge clk) disable iff (core_off) zqcl_now && init_seen_q);

  // cover DFI data cases

  c_rd_straddle :
  cover property (@(posedge clk) disable iff (core_off)
      rd_valid_q[NUM_PHASE-1] && !rd_valid_q[0] && dfi_rddata_valid[0]);

  c_wr_straddle :
  cover property (@(posedge clk) disable iff (core_off)
      wr_en_q[NUM_PHASE-1] && !wr_en_q[0] && dfi_wrdata_en[0]);

  c_rd_missing :
  cover property (@(posedge clk) disable iff (core_off)
      running_q && |(rd_expected & ~dfi_rddata_valid));

  c_rd_stray :
  cover property (@(posedge clk) disable iff (core_off)
      running_q && |(dfi_rddata_valid & ~rd_expected));

  c_rd_before_init :
  cover property (@(posedge clk) disable iff (core_off) !running_q && |dfi_rddata_valid);

  // classify accepted bursts and responses

  localparam int unsigned NUM_BURST_TYPES = 1 << AXI_BURST_W;
  localparam int unsigned NUM_SIZES = $clog2(AXI_STRB_W) + 2;
  localparam int unsigned NUM_WRAP_LENS = 4;

  logic [NUM_BURST_TYPES-1:0] ar_burst_seen;
  logic [NUM_BURST_TYPES-1:0] aw_burst_seen;
  logic [NUM_SIZES-1:0] ar_size_seen;
  logic [NUM_SIZES-1:0] aw_size_seen;
  logic [NUM_WRAP_LENS-1:0] wrap_len_seen;
  logic wrap_bad_seen;
  logic incr_max_seen;
  logic lock_seen;
  logic [(1 << AXI_RESP_W)-1:0] r_resp_seen;
  logic [(1 << AXI_RESP_W)-1:0] b_resp_seen;

  // The last size index stands for every size above the data width.
  function automatic logic [NUM_SIZES-1:0] size_onehot(input logic [AXI_SIZE_W-1:0] size);
    logic [NUM_SIZES-1:0] onehot;
    onehot = '0;
    if (size < AXI_SIZE_W'(NUM_SIZES - 1)) begin
      onehot[size] = 1'b1;
    end else begin
      onehot[NUM_SIZES-1] = 1'b1;
    end
    return onehot;
  endfunction

  function automatic logic [NUM_WRAP_LENS:0] wrap_onehot(input logic [AXI_LEN_W-1:0] len);
    logic [NUM_WRAP_LENS:0] onehot;
    onehot = '0;
    case (len)
      8'd1: onehot[0] = 1'b1;
      8'd3: onehot[1] = 1'b1;
      8'd7: onehot[2] = 1'b1;
      8'd15: onehot[3] = 1'b1;
      default: onehot[NUM_WRAP_LENS] = 1'b1;
    endcase
    return onehot;
  endfunction

  always_comb begin
    ar_burst_seen = '0;
    aw_burst_seen = '0;
    ar_size_seen = '0;
    aw_size_seen = '0;
    wrap_len_seen = '0;
    wrap_bad_seen = 1'b0;
    incr_max_seen = 1'b0;
    lock_seen = 1'b0;
    r_resp_seen = '0;
    b_resp_seen = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (ar_hs[r]) begin
        ar_burst_seen[axi_arburst[r]] = 1'b1;
        ar_size_seen = ar_size_seen | size_onehot(axi_arsize[r]);
        if (axi_arburst[r] == AXI_BURST_WRAP) begin
          {wrap_bad_seen, wrap_len_seen} = {wrap_bad_seen, wrap_len_seen} | wrap_onehot(axi_arlen[r]);
        end
        incr_max_seen |= (axi_arburst[r] == AXI_BURST_INCR) && (axi_arlen[r] == '1);
        lock_seen |= axi_arlock[r];
      end
      if (aw_hs[r]) begin
        aw_burst_seen[axi_awburst[r]] = 1'b1;
        aw_size_seen = aw_size_seen | size_onehot(axi_awsize[r]);
        if (axi_awburst[r] == AXI_BURST_WRAP) begin
          {wrap_bad_seen, wrap_len_seen} = {wrap_bad_seen, wrap_len_seen} | wrap_onehot(axi_awlen[r]);
        end
        incr_max_seen |= (axi_awburst[r] == AXI_BURST_INCR) && (axi_awlen[r] == '1);
        lock_seen |= axi_awlock[r];
      end
      if (axi_rvalid[r] && axi_rready[r]) begin
        r_resp_seen[axi_rresp[r]] = 1'b1;
      end
      if (b_hs[r]) begin
        b_resp_seen[axi_bresp[r]] = 1'b1;
      end
    end
  end

  // FIXED, INCR, WRAP and the reserved type
  c_ar_fixed : cover property (@(posedge clk) disable iff (core_off) ar_burst_seen[0]);
  c_ar_incr : cover property (@(posedge clk) disable iff (core_off) ar_burst_seen[1]);
  c_ar_wrap : cover property (@(posedge clk) disable iff (core_off) ar_burst_seen[2]);
  c_ar_reserved : cover property (@(posedge clk) disable iff (core_off) ar_burst_seen[3]);
  c_aw_fixed : cover property (@(posedge clk) disable iff (core_off) aw_burst_seen[0]);
  c_aw_incr : cover property (@(posedge clk) disable iff (core_off) aw_burst_seen[1]);
  c_aw_wrap : cover property (@(posedge clk) disable iff (core_off) aw_burst_seen[2]);
  c_aw_reserved : cover property (@(posedge clk) disable iff (core_off) aw_burst_seen[3]);

  // 1 to 16 bytes, then any size above the data width
  c_ar_size1 : cover property (@(posedge clk) disable iff (core_off) ar_size_seen[0]);
  c_ar_size2 : cover property (@(posedge clk) disable iff (core_off) ar_size_seen[1]);
  c_ar_size4 : cover property (@(posedge clk) disable iff (core_off) ar_size_seen[2]);
  c_ar_size8 : cover property (@(posedge clk) disable iff (core_off) ar_size_seen[3]);
  c_ar_size16 : cover property (@(posedge clk) disable iff (core_off) ar_size_seen[4]);
  c_ar_size_over : cover property (@(posedge clk) disable iff (core_off) ar_size_seen[5]);
  c_aw_size1 : cover property (@(posedge clk) disable iff (core_off) aw_size_seen[0]);
  c_aw_size2 : cover property (@(posedge clk) disable iff (core_off) aw_size_seen[1]);
  c_aw_size4 : cover property (@(posedge clk) disable iff (core_off) aw_size_seen[2]);
  c_aw_size8 : cover property (@(posedge clk) disable iff (core_off) aw_size_seen[3]);
  c_aw_size16 : cover property (@(posedge clk) disable iff (core_off) aw_size_seen[4]);
  c_aw_size_over : cover property (@(posedge clk) disable iff (core_off) aw_size_seen[5]);

  // WRAP of 2, 4, 8 and 16 beats
  c_wrap2 : cover property (@(posedge clk) disable iff (core_off) wrap_len_seen[0]);
  c_wrap4 : cover property (@(posedge clk) disable iff (core_off) wrap_len_seen[1]);
  c_wrap8 : cover property (@(posedge clk) disable iff (core_off) wrap_len_seen[2]);
  c_wrap16 : cover property (@(posedge clk) disable iff (core_off) wrap_len_seen[3]);

  c_wrap_bad_len : cover property (@(posedge clk) disable iff (core_off) wrap_bad_seen);
  c_incr_256 : cover property (@(posedge clk) disable iff (core_off) incr_max_seen);
  c_exclusive : cover property (@(posedge clk) disable iff (core_off) lock_seen);

  c_r_slverr : cover property (@(posedge clk) disable iff (core_off) r_resp_seen[AXI_RESP_SLVERR]);
  c_r_decerr : cover property (@(posedge clk) disable iff (core_off) r_resp_seen[AXI_RESP_DECERR]);
  c_b_slverr : cover property (@(posedge clk) disable iff (core_off) b_resp_seen[AXI_RESP_SLVERR]);
  c_b_decerr : cover property (@(posedge clk) disable iff (core_off) b_resp_seen[AXI_RESP_DECERR]);

  c_eight_reads : cover property (@(posedge clk) disable iff (core_off) |reads_full);
  c_eight_writes : cover property (@(posedge clk) disable iff (core_off) |writes_full);

  c_rready_low_1000 : cover property (@(posedge clk) disable iff (core_off) |r_stall_long);
  c_bready_low_1000 : cover property (@(posedge clk) disable iff (core_off) |b_stall_long);

  // cover resets

  c_core_reset_busy :
  cover property (@(posedge clk) !rst_n && traffic_before_reset_q);

  c_request_after_core_reset :
  cover property (@(posedge clk) disable iff (core_off)
      (core_released_q != '0) && |(axi_arvalid | axi_awvalid));

  c_apb_reset_busy :
  cover property (@(posedge pclk) !presetn && apb_waiting_q);

  c_apb_after_apb_reset :
  cover property (@(posedge pclk) disable iff (apb_off) (apb_released_q != '0) && apb_psel);

  c_apb_in_core_reset :
  cover property (@(posedge pclk) disable iff (apb_off)
      !rst_n && apb_psel && apb_penable && apb_pready && apb_pslverr);

  // cover register writes and the interrupt

  logic apb_done;
  logic apb_part_access;

  assign apb_done = apb_psel && apb_penable && apb_pready;
  assign apb_part_access = (apb_paddr >= REG_PART_BASE) &&
      (apb_paddr < REG_PART_BASE + APB_ADDR_W'(4 * NUM_REQ));

  c_drain_busy :
  cover property (@(posedge pclk) disable iff (apb_off)
      apb_write_ok && (apb_paddr == REG_CTRL) && apb_pwdata[CTRL_DRAIN_REQ] && (busy_ports != '0));

  c_part_write :
  cover property (@(posedge pclk) disable iff (apb_off) apb_write_ok && apb_part_access);

  c_part_refused :
  cover property (@(posedge pclk) disable iff (apb_off)
      apb_done && apb_pwrite && apb_pslverr && apb_part_access && rst_n);

  c_init_refused :
  cover property (@(posedge pclk) disable iff (apb_off)
      apb_done && apb_pwrite && apb_pslverr && (apb_paddr == REG_CTRL) &&
      apb_pwdata[CTRL_INIT_START] && rst_n);

  c_irq_rise :
  cover property (@(posedge clk) disable iff (core_off) irq && !irq_q);

endmodule

// Requestor r takes bit or field r of every AXI vector.
bind bfy_dmc_top bfy_dmc_cover u_bfy_dmc_cover (
    .clk(clk),
    .rst_n(rst_n),
    .pclk(pclk),
    .presetn(presetn),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .axi_awvalid({
        axi7_awvalid,
        axi6_awvalid,
        axi5_awvalid,
        axi4_awvalid,
        axi3_awvalid,
        axi2_awvalid,
        axi1_awvalid,
        axi0_awvalid
    }),
    .axi_awready({
        axi7_awready,
        axi6_awready,
        axi5_awready,
        axi4_awready,
        axi3_awready,
        axi2_awready,
        axi1_awready,
        axi0_awready
    }),
    .axi_awlen({
        axi7_awlen,
        axi6_awlen,
        axi5_awlen,
        axi4_awlen,
        axi3_awlen,
        axi2_awlen,
        axi1_awlen,
        axi0_awlen
    }),
    .axi_awsize({
        axi7_awsize,
        axi6_awsize,
        axi5_awsize,
        axi4_awsize,
        axi3_awsize,
        axi2_awsize,
        axi1_awsize,
        axi0_awsize
    }),
    .axi_awburst({
        axi7_awburst,
        axi6_awburst,
        axi5_awburst,
        axi4_awburst,
        axi3_awburst,
        axi2_awburst,
        axi1_awburst,
        axi0_awburst
    }),
    .axi_awlock({
        axi7_awlock,
        axi6_awlock,
        axi5_awlock,
        axi4_awlock,
        axi3_awlock,
        axi2_awlock,
        axi1_awlock,
        axi0_awlock
    }),
    .axi_wvalid({
        axi7_wvalid,
        axi6_wvalid,
        axi5_wvalid,
        axi4_wvalid,
        axi3_wvalid,
        axi2_wvalid,
        axi1_wvalid,
        axi0_wvalid
    }),
    .axi_wready({
        axi7_wready,
        axi6_wready,
        axi5_wready,
        axi4_wready,
        axi3_wready,
        axi2_wready,
        axi1_wready,
        axi0_wready
    }),
    .axi_wlast({
        axi7_wlast,
        axi6_wlast,
        axi5_wlast,
        axi4_wlast,
        axi3_wlast,
        axi2_wlast,
        axi1_wlast,
        axi0_wlast
    }),
    .axi_bvalid({
        axi7_bvalid,
        axi6_bvalid,
        axi5_bvalid,
        axi4_bvalid,
        axi3_bvalid,
        axi2_bvalid,
        axi1_bvalid,
        axi0_bvalid
    }),
    .axi_bready({
        axi7_bready,
        axi6_bready,
        axi5_bready,
        axi4_bready,
        axi3_bready,
        axi2_bready,
        axi1_bready,
        axi0_bready
    }),
    .axi_bresp({
        axi7_bresp,
        axi6_bresp,
        axi5_bresp,
        axi4_bresp,
        axi3_bresp,
        axi2_bresp,
        axi1_bresp,
        axi0_bresp
    }),
    .axi_arvalid({
        axi7_arvalid,
        axi6_arvalid,
        axi5_arvalid,
        axi4_arvalid,
        axi3_arvalid,
        axi2_arvalid,
        axi1_arvalid,
        axi0_arvalid
    }),
    .axi_arready({
        axi7_arready,
        axi6_arready,
        axi5_arready,
        axi4_arready,
        axi3_arready,
        axi2_arready,
        axi1_arready,
        axi0_arready
    }),
    .axi_arlen({
        axi7_arlen,
        axi6_arlen,
        axi5_arlen,
        axi4_arlen,
        axi3_arlen,
        axi2_arlen,
        axi1_arlen,
        axi0_arlen
    }),
    .axi_arsize({
        axi7_arsize,
        axi6_arsize,
        axi5_arsize,
        axi4_arsize,
        axi3_arsize,
        axi2_arsize,
        axi1_arsize,
        axi0_arsize
    }),
    .axi_arburst({
        axi7_arburst,
        axi6_arburst,
        axi5_arburst,
        axi4_arburst,
        axi3_arburst,
        axi2_arburst,
        axi1_arburst,
        axi0_arburst
    }),
    .axi_arlock({
        axi7_arlock,
        axi6_arlock,
        axi5_arlock,
        axi4_arlock,
        axi3_arlock,
        axi2_arlock,
        axi1_arlock,
        axi0_arlock
    }),
    .axi_rvalid({
        axi7_rvalid,
        axi6_rvalid,
        axi5_rvalid,
        axi4_rvalid,
        axi3_rvalid,
        axi2_rvalid,
        axi1_rvalid,
        axi0_rvalid
    }),
    .axi_rready({
        axi7_rready,
        axi6_rready,
        axi5_rready,
        axi4_rready,
        axi3_rready,
        axi2_rready,
        axi1_rready,
        axi0_rready
    }),
    .axi_rlast({
        axi7_rlast,
        axi6_rlast,
        axi5_rlast,
        axi4_rlast,
        axi3_rlast,
        axi2_rlast,
        axi1_rlast,
        axi0_rlast
    }),
    .axi_rresp({
        axi7_rresp,
        axi6_rresp,
        axi5_rresp,
        axi4_rresp,
        axi3_rresp,
        axi2_rresp,
        axi1_rresp,
        axi0_rresp
    }),
    .dfi_wrdata_en(dfi_wrdata_en),
    .dfi_rddata_en(dfi_rddata_en),
    .dfi_rddata_valid(dfi_rddata_valid),
    .dfi_init_start(dfi_init_start),
    .dfi_train_start(dfi_train_start),
    .dfi_train_done(dfi_train_done),
    .irq(irq),
    .sched_issue(u_sched.sched_issue)
);
