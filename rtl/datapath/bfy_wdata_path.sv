// Write data path

module bfy_wdata_path
  import bfy_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The read timing fields belong to the read path.
    input  bfy_dfi_timing_t                                 cfg_dfi_timing,
    // verilator lint_on UNUSEDSIGNAL
    input  bfy_issue_t      [NUM_PHASE-1:0]                 sched_issue,
    input  bfy_wstage_t     [  NUM_REQ-1:0]                 port_wdp_wstage,
    output logic            [  NUM_REQ-1:0]                 wdp_port_wstage_take,
    output logic            [  NUM_REQ-1:0]                 wdp_port_wr_done,
    output logic            [NUM_PHASE-1:0]                 dfi_wrdata_en,
    output logic            [NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    output logic            [NUM_PHASE-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,
    output logic                                            wdp_regs_idle
);

  // Field maxima of the DFI timing set every depth below.
  localparam bfy_dfi_timing_t TIMING_MAX = '1;
  localparam int unsigned WRLAT_MAX = int'(TIMING_MAX.tphy_wrlat);
  localparam int unsigned WRDATA_MAX = int'(TIMING_MAX.tphy_wrdata);
  localparam int unsigned LEAD_CLOCKS = 2 * NUM_PHASE;

  localparam int unsigned EN_FUTURE_LEN = NUM_PHASE + WRLAT_MAX - LEAD_CLOCKS;
  localparam int unsigned EN_IDX_W = $clog2(EN_FUTURE_LEN);
  localparam int unsigned DATA_FUTURE_LEN = NUM_PHASE + WRLAT_MAX + WRDATA_MAX - LEAD_CLOCKS;
  localparam int unsigned DATA_IDX_W = $clog2(DATA_FUTURE_LEN);

  // A line leaves the queue in the cycle before its first data clock, so it
  // is held for at most (tphy_wrlat + tphy_wrdata) / 4 cycles. WRs are at
  // least tCCD_S = 4 clocks apart, which bounds the lines held at once by
  // ceil((63 + 15) / 4) = 20 at the field maxima.
  localparam int unsigned QUEUE_DEPTH = (WRLAT_MAX + WRDATA_MAX + NUM_PHASE - 1) / NUM_PHASE;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [NUM_PHASE-1:0][DFI_DATA_W-1:0] chunk_data_t;
  typedef logic [NUM_PHASE-1:0][DFI_MASK_W-1:0] chunk_mask_t;

  typedef struct packed {
    logic [REQ_W-1:0]       req;
    logic [LINE_MASK_W-1:0] mask;
    logic [LINE_W-1:0]      data;
  } wline_t;

  logic                                         wr_issue_valid;
  logic   [        PHASE_W-1:0]                 wr_issue_phase;
  logic   [          REQ_W-1:0]                 wr_issue_req;

  logic                                         queue_push;
  wline_t                                       queue_in;
  // verilator lint_off UNUSEDSIGNAL
  // Queue flags are read only by the bound checker.
  logic                                         queue_ready;
  logic                                         queue_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                                         queue_pop;
  wline_t                                       queue_head;
  logic   [  QUEUE_COUNT_W-1:0]                 queue_count;

  logic   [       EN_IDX_W-1:0]                 en_idx;
  logic   [  EN_FUTURE_LEN-1:0]                 en_future_d;
  logic   [  EN_FUTURE_LEN-1:0]                 en_future_q;
  logic   [      NUM_PHASE-1:0]                 en_now_q;
  logic   [    2*NUM_PHASE-1:0]                 en_window;
  logic   [      NUM_PHASE-1:0]                 en_d;
  logic   [      NUM_PHASE-1:0]                 en_q;

  logic   [     DATA_IDX_W-1:0]                 data_idx;
  logic   [DATA_FUTURE_LEN-1:0]                 data_future_d;
  logic   [DATA_FUTURE_LEN-1:0]                 data_future_q;
  logic                                         data_start;
  logic   [        PHASE_W-1:0]                 data_start_phase;

  logic   [      NUM_PHASE-1:0][DFI_DATA_W-1:0] head_data;
  logic   [      NUM_PHASE-1:0][DFI_MASK_W-1:0] head_mask;
  logic   [      NUM_PHASE-1:0][DFI_DATA_W-1:0] rot_data;
  logic   [      NUM_PHASE-1:0][DFI_MASK_W-1:0] rot_mask;
  logic   [      NUM_PHASE-1:0]                 carry_phase_d;
  logic   [      NUM_PHASE-1:0]                 carry_phase_q;
  logic                                         carry_done_d;
  logic                                         carry_done_q;
  logic   [          REQ_W-1:0]                 carry_req_q;
  logic   [      NUM_PHASE-1:0][DFI_DATA_W-1:0] carry_data_q;
  logic   [      NUM_PHASE-1:0][DFI_MASK_W-1:0] carry_mask_q;

  logic   [      NUM_PHASE-1:0][DFI_DATA_W-1:0] wrdata_d;
  logic   [      NUM_PHASE-1:0][DFI_DATA_W-1:0] wrdata_q;
  logic   [      NUM_PHASE-1:0][DFI_MASK_W-1:0] wrmask_d;
  logic   [      NUM_PHASE-1:0][DFI_MASK_W-1:0] wrmask_q;
  logic   [        NUM_REQ-1:0]                 wr_done_d;
  logic   [        NUM_REQ-1:0]                 wr_done_q;

  // find the WR on the issue bus, at most one per cycle
  always_comb begin
    wr_issue_valid = 1'b0;
    wr_issue_phase = '0;
    wr_issue_req   = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (sched_issue[p].valid && (sched_issue[p].cmd == CMD_WR)) begin
        wr_issue_valid = 1'b1;
        wr_issue_phase = PHASE_W'(p);
        wr_issue_req   = sched_issue[p].req;
      end
    end
  end

  // take the staged line in the WR cycle
  always_comb begin
    wdp_port_wstage_take = '0;
    wdp_port_wstage_take[wr_issue_req] = wr_issue_valid;
  end

  assign queue_push = wr_issue_valid;
  assign queue_in = '{
          req: wr_issue_req,
          mask: port_wdp_wstage[wr_issue_req].mask,
          data: port_wdp_wstage[wr_issue_req].data
      };

  bfy_fifo #(
      .WIDTH($bits(wline_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(queue_push),
      .wr_ready(queue_ready),
      .wr_data (queue_in),
      .rd_valid(queue_valid),
      .rd_ready(queue_pop),
      .rd_data (queue_head),
      .count   (queue_count)
  );

  // Both schedules count clocks from the cycle after next, where the
  // earliest burst (tphy_wrlat 8 at phase 0) can start.
  assign en_idx = EN_IDX_W'(wr_issue_phase) + cfg_dfi_timing.tphy_wrlat - EN_IDX_W'(LEAD_CLOCKS);
  assign data_idx = DATA_IDX_W'(wr_issue_phase) + DATA_IDX_W'(cfg_dfi_timing.tphy_wrlat)
      + DATA_IDX_W'(cfg_dfi_timing.tphy_wrdata) - DATA_IDX_W'(LEAD_CLOCKS);

  // schedule enable and data starts
  always_comb begin
    en_future_d   = en_future_q >> NUM_PHASE;
    data_future_d = data_future_q >> NUM_PHASE;
    for (int unsigned k = 0; k < EN_FUTURE_LEN; k++) begin
      if (wr_issue_valid && (en_idx == EN_IDX_W'(k))) begin
        en_future_d[k] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < DATA_FUTURE_LEN; k++) begin
      if (wr_issue_valid && (data_idx == DATA_IDX_W'(k))) begin
        data_future_d[k] = 1'b1;
      end
    end
  end

  // stretch each enable start over four clocks
  assign en_window = {en_future_q[NUM_PHASE-1:0], en_now_q};

  always_comb begin
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      en_d[q] = |en_window[q+1+:NUM_PHASE];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_future_q   <= '0;
      data_future_q <= '0;
      en_now_q      <= '0;
      en_q          <= '0;
    end else begin
      en_future_q   <= en_future_d;
      data_future_q <= data_future_d;
      en_now_q      <= en_future_q[NUM_PHASE-1:0];
      en_q          <= en_d;
    end
  end

  // locate a data burst starting next cycle
  always_comb begin
    data_start       = 1'b0;
    data_start_phase = '0;
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      if (data_future_q[q] && !data_start) begin
        data_start       = 1'b1;
        data_start_phase = PHASE_W'(q);
      end
    end
  end

  assign queue_pop = data_start;

  // rotate the head line so chunk 0 lands on the start phase
  assign head_data = chunk_data_t'(queue_head.data);
  assign head_mask = chunk_mask_t'(queue_head.mask);

  always_comb begin
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      logic [PHASE_W-1:0] chunk;
      chunk       = PHASE_W'(q) - data_start_phase;
      rot_data[q] = head_data[chunk];
      rot_mask[q] = head_mask[chunk];
    end
  end

  // merge the new burst with the tail of the previous one
  always_comb begin
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      if (data_start && (PHASE_W'(q) >= data_start_phase)) begin
        wrdata_d[q] = rot_data[q];
        wrmask_d[q] = rot_mask[q];
      end else if (carry_phase_q[q]) begin
        wrdata_d[q] = carry_data_q[q];
        wrmask_d[q] = carry_mask_q[q];
      end else begin
        wrdata_d[q] = '0;
        wrmask_d[q] = '0;
      end
      carry_phase_d[q] = data_start && (PHASE_W'(q) < data_start_phase);
    end
    carry_done_d = data_start && (data_start_phase != '0);
  end

  // signal completion in the cycle of the last data clock
  always_comb begin
    wr_done_d = '0;
    if (data_start && (data_start_phase == '0)) begin
      wr_done_d[queue_head.req] = 1'b1;
    end else if (carry_done_q) begin
      wr_done_d[carry_req_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_phase_q <= '0;
      carry_done_q  <= 1'b0;
      carry_req_q   <= '0;
      wr_done_q     <= '0;
    end else begin
      carry_phase_q <= carry_phase_d;
      carry_done_q  <= carry_done_d;
      wr_done_q     <= wr_done_d;
      if (data_start) begin
        carry_req_q <= queue_head.req;
      end
    end
  end

  // hold the tail chunks and drive the data pins
  always_ff @(posedge clk) begin
    if (data_start) begin
      carry_data_q <= rot_data;
      carry_mask_q <= rot_mask;
    end
    wrdata_q <= wrdata_d;
    wrmask_q <= wrmask_d;
  end

  assign dfi_wrdata_en = en_q;
  assign dfi_wrdata = wrdata_q;
  assign dfi_wrdata_mask = wrmask_q;
  assign wdp_port_wr_done = wr_done_q;

  assign wdp_regs_idle = !wr_issue_valid && (queue_count == '0) && (en_future_q == '0)
      && (en_now_q == '0) && (en_q == '0) && (data_future_q == '0) && !carry_done_q
      && (wr_done_q == '0);

endmodule
