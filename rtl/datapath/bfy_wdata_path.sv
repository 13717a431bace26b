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
    output logic            [  NUM_REQ-1:0]                 wdp_port_line_read,
    output logic            [BUF_IDX_W-1:0]                 wdp_port_line_idx,
    input  bfy_wline_t      [  NUM_REQ-1:0]                 port_wdp_line,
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

  // The line is read two cycles before its first data clock. A tag waits at
  // most (3 + 63 + 15) / 4 - 2 = 18 cycles for that, and WRs are at least a
  // cycle apart, so 18 tags are queued at most. The queue takes no push while
  // full, even with a pop in the same cycle, so it holds one more.
  localparam int unsigned OFFSET_W = $clog2(NUM_PHASE + WRLAT_MAX + WRDATA_MAX);
  localparam int unsigned WAIT_MAX = (NUM_PHASE - 1 + WRLAT_MAX + WRDATA_MAX) / NUM_PHASE - 2;
  localparam int unsigned QUEUE_DEPTH = WAIT_MAX + 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WAIT_W = OFFSET_W - PHASE_W;
  localparam logic [WAIT_W-1:0] READ_LEAD = WAIT_W'(2'd2);

  typedef logic [NUM_PHASE-1:0][DFI_DATA_W-1:0] chunk_data_t;
  typedef logic [NUM_PHASE-1:0][DFI_MASK_W-1:0] chunk_mask_t;

  typedef struct packed {
    logic [REQ_W-1:0]     req;
    logic [BUF_IDX_W-1:0] buf_idx;
    logic [PHASE_W-1:0]   phase;
  } wtag_t;

  logic                                           wr_issue_valid;
  logic       [      PHASE_W-1:0]                 wr_issue_phase;
  logic       [        REQ_W-1:0]                 wr_issue_req;
  logic       [    BUF_IDX_W-1:0]                 wr_issue_idx;
  logic       [     OFFSET_W-1:0]                 data_offset;
  logic       [       WAIT_W-1:0]                 read_wait;
  logic                                           read_direct;

  logic                                           queue_push;
  wtag_t                                          queue_in;
  // verilator lint_off UNUSEDSIGNAL
  // Queue flags are read only by the bound checker.
  logic                                           queue_ready;
  logic                                           queue_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic                                           queue_pop;
  wtag_t                                          queue_head;
  logic       [QUEUE_COUNT_W-1:0]                 queue_count;
  logic       [     WAIT_MAX-1:0]                 read_due_d;
  logic       [     WAIT_MAX-1:0]                 read_due_q;

  logic                                           read_now;
  wtag_t                                          read_tag;
  logic                                           fetch_valid_q;
  logic       [        REQ_W-1:0]                 fetch_req_q;
  logic       [      PHASE_W-1:0]                 fetch_phase_q;

  logic       [     EN_IDX_W-1:0]                 en_idx;
  logic       [EN_FUTURE_LEN-1:0]                 en_future_d;
  logic       [EN_FUTURE_LEN-1:0]                 en_future_q;
  logic       [    NUM_PHASE-1:0]                 en_now_q;
  logic       [  2*NUM_PHASE-1:0]                 en_window;
  logic       [    NUM_PHASE-1:0]                 en_d;
  logic       [    NUM_PHASE-1:0]                 en_q;

  logic                                           data_start;
  logic       [      PHASE_W-1:0]                 data_start_phase;
  bfy_wline_t                                     fetch_line;
  logic       [    NUM_PHASE-1:0][DFI_DATA_W-1:0] line_data;
  logic       [    NUM_PHASE-1:0][DFI_MASK_W-1:0] line_mask;
  logic       [    NUM_PHASE-1:0][DFI_DATA_W-1:0] rot_data;
  logic       [    NUM_PHASE-1:0][DFI_MASK_W-1:0] rot_mask;
  logic       [    NUM_PHASE-1:0]                 carry_phase_d;
  logic       [    NUM_PHASE-1:0]                 carry_phase_q;
  logic                                           carry_done_d;
  logic                                           carry_done_q;
  logic       [        REQ_W-1:0]                 carry_req_q;
  logic       [    NUM_PHASE-1:0][DFI_DATA_W-1:0] carry_data_q;
  logic       [    NUM_PHASE-1:0][DFI_MASK_W-1:0] carry_mask_q;

  logic       [    NUM_PHASE-1:0][DFI_DATA_W-1:0] wrdata_d;
  logic       [    NUM_PHASE-1:0][DFI_DATA_W-1:0] wrdata_q;
  logic       [    NUM_PHASE-1:0][DFI_MASK_W-1:0] wrmask_d;
  logic       [    NUM_PHASE-1:0][DFI_MASK_W-1:0] wrmask_q;
  logic       [      NUM_REQ-1:0]                 wr_done_d;
  logic       [      NUM_REQ-1:0]                 wr_done_q;

  // find the WR on the issue bus, at most one per cycle
  always_comb begin
    wr_issue_valid = 1'b0;
    wr_issue_phase = '0;
    wr_issue_req   = '0;
    wr_issue_idx   = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (sched_issue[p].valid && (sched_issue[p].cmd == CMD_WR)) begin
        wr_issue_valid = 1'b1;
        wr_issue_phase = PHASE_W'(p);
        wr_issue_req   = sched_issue[p].req;
        wr_issue_idx   = sched_issue[p].buf_idx;
      end
    end
  end

  // place the first data clock and the line read two cycles ahead of it
  assign data_offset = OFFSET_W'(wr_issue_phase) + OFFSET_W'(cfg_dfi_timing.tphy_wrlat)
      + OFFSET_W'(cfg_dfi_timing.tphy_wrdata);
  assign read_wait = data_offset[OFFSET_W-1:PHASE_W] - READ_LEAD;
  assign read_direct = wr_issue_valid && (read_wait == '0);

  // queue the tags of WRs that read later
  assign queue_push = wr_issue_valid && (read_wait != '0);
  assign queue_in = '{req: wr_issue_req, buf_idx: wr_issue_idx, phase: data_offset[PHASE_W-1:0]};

  bfy_fifo #(
      .WIDTH($bits(wtag_t)),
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

  // A bit per waiting tag marks its read cycle, and tags leave in WR order
  // because their read cycles rise with their WR clocks.
  always_comb begin
    read_due_d = read_due_q >> 1;
    for (int unsigned k = 0; k < WAIT_MAX; k++) begin
      if (queue_push && (read_wait == WAIT_W'(k + 1))) begin
        read_due_d[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_due_q <= '0;
    end else begin
      read_due_q <= read_due_d;
    end
  end

  assign queue_pop = read_due_q[0];

  // request the line from its port
  assign read_now  = queue_pop || read_direct;
  assign read_tag  = queue_pop ? queue_head : queue_in;

  always_comb begin
    wdp_port_line_read = '0;
    wdp_port_line_read[read_tag.req] = read_now;
  end

  assign wdp_port_line_idx = read_tag.buf_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_req_q   <= '0;
      fetch_phase_q <= '0;
    end else begin
      fetch_valid_q <= read_now;
      if (read_now) begin
        fetch_req_q   <= read_tag.req;
        fetch_phase_q <= read_tag.phase;
      end
    end
  end

  // The enable schedule counts clocks from the cycle after next, where the
  // earliest burst (tphy_wrlat 8 at phase 0) can start.
  assign en_idx = EN_IDX_W'(wr_issue_phase) + cfg_dfi_timing.tphy_wrlat - EN_IDX_W'(LEAD_CLOCKS);

  always_comb begin
    en_future_d = en_future_q >> NUM_PHASE;
    for (int unsigned k = 0; k < EN_FUTURE_LEN; k++) begin
      if (wr_issue_valid && (en_idx == EN_IDX_W'(k))) begin
        en_future_d[k] = 1'b1;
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
      en_future_q <= '0;
      en_now_q    <= '0;
      en_q        <= '0;
    end else begin
      en_future_q <= en_future_d;
      en_now_q    <= en_future_q[NUM_PHASE-1:0];
      en_q        <= en_d;
    end
  end

  // rotate the fetched line so chunk 0 lands on the start phase
  assign data_start = fetch_valid_q;
  assign data_start_phase = fetch_phase_q;
  assign fetch_line = port_wdp_line[fetch_req_q];
  assign line_data = chunk_data_t'(fetch_line.data);
  assign line_mask = chunk_mask_t'(fetch_line.mask);

  always_comb begin
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      logic [PHASE_W-1:0] chunk;
      chunk       = PHASE_W'(q) - data_start_phase;
      rot_data[q] = line_data[chunk];
      rot_mask[q] = line_mask[chunk];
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
      wr_done_d[fetch_req_q] = 1'b1;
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
        carry_req_q <= fetch_req_q;
      end
    end
  end

  // Hold the tail chunks and drive the data pins. Both are cleared by reset
  // so that no burst of before the reset can reach the pins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_data_q <= '0;
      carry_mask_q <= '0;
      wrdata_q     <= '0;
      wrmask_q     <= '0;
    end else begin
      if (data_start) begin
        carry_data_q <= rot_data;
        carry_mask_q <= rot_mask;
      end
      wrdata_q <= wrdata_d;
      wrmask_q <= wrmask_d;
    end
  end

  assign dfi_wrdata_en = en_q;
  assign dfi_wrdata = wrdata_q;
  assign dfi_wrdata_mask = wrmask_q;
  assign wdp_port_wr_done = wr_done_q;

  // busy until the cycle after the last data clock
  assign wdp_regs_idle = !wr_issue_valid && (queue_count == '0) && (read_due_q == '0)
      && !fetch_valid_q && (en_future_q == '0) && (en_now_q == '0) && (en_q == '0)
      && !carry_done_q && (wr_done_q == '0);

endmodule
