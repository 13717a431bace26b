// Read data path

module bfy_rdata_path
  import bfy_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The write timing fields belong to the write path.
    input  bfy_dfi_timing_t                                 cfg_dfi_timing,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                            regs_init_done,
    input  bfy_issue_t      [NUM_PHASE-1:0]                 sched_issue,
    output logic            [NUM_PHASE-1:0]                 dfi_rddata_en,
    input  logic            [NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_rddata,
    input  logic            [NUM_PHASE-1:0]                 dfi_rddata_valid,
    output bfy_rline_t                                      rdp_port_rline,
    output logic            [  NUM_REQ-1:0]                 rdp_mon_rd_done,
    output logic                                            rdp_regs_rd_missing,
    output logic                                            rdp_regs_rd_stray,
    output logic                                            rdp_regs_idle
);

  // Field maxima of the DFI timing set every depth below.
  localparam bfy_dfi_timing_t TIMING_MAX = '1;
  localparam int unsigned RDDATA_EN_MAX = int'(TIMING_MAX.trddata_en);
  localparam int unsigned RDLAT_MAX = int'(TIMING_MAX.tphy_rdlat);
  localparam int unsigned LEAD_CLOCKS = 2 * NUM_PHASE;

  localparam int unsigned EN_FUTURE_LEN = NUM_PHASE + RDDATA_EN_MAX - LEAD_CLOCKS;
  localparam int unsigned EN_IDX_W = $clog2(EN_FUTURE_LEN);

  // Offset of the first data clock from the cycle of the RD, in clocks.
  localparam int unsigned OFFSET_MAX = NUM_PHASE - 1 + RDDATA_EN_MAX + RDLAT_MAX;
  localparam int unsigned OFFSET_W = $clog2(OFFSET_MAX + 1);

  // A tag leaves the FIFO in the cycle before its first data clock, at most
  // (trddata_en + tphy_rdlat) / 4 cycles after its RD. RDs are at least
  // tCCD_S = 4 clocks apart, which bounds the tags held at once by
  // ceil((63 + 63) / 4) = 32 at the field maxima.
  localparam int unsigned TAG_DEPTH = (RDDATA_EN_MAX + RDLAT_MAX + NUM_PHASE - 1) / NUM_PHASE;
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  // The stamp only has to outrun the longest wait of a tag.
  localparam int unsigned STAMP_W = $clog2(OFFSET_MAX / NUM_PHASE + 1) + 1;

  typedef struct packed {
    logic [REQ_W-1:0]     req;
    logic [BUF_IDX_W-1:0] buf_idx;
    logic [STAMP_W-1:0]   due;
    logic [PHASE_W-1:0]   phase;
  } rtag_t;

  typedef struct packed {
    logic [REQ_W-1:0]     req;
    logic [BUF_IDX_W-1:0] buf_idx;
    logic [PHASE_W-1:0]   phase;
  } rburst_t;

  logic                                        rd_issue_valid;
  logic    [      PHASE_W-1:0]                 rd_issue_phase;
  logic    [        REQ_W-1:0]                 rd_issue_req;
  logic    [    BUF_IDX_W-1:0]                 rd_issue_buf_idx;

  logic    [     EN_IDX_W-1:0]                 en_idx;
  logic    [EN_FUTURE_LEN-1:0]                 en_future_d;
  logic    [EN_FUTURE_LEN-1:0]                 en_future_q;
  logic    [    NUM_PHASE-1:0]                 en_now_q;
  logic    [  2*NUM_PHASE-1:0]                 en_window;
  logic    [    NUM_PHASE-1:0]                 en_d;
  logic    [    NUM_PHASE-1:0]                 en_q;

  logic    [      STAMP_W-1:0]                 stamp_q;
  logic    [     OFFSET_W-1:0]                 rd_offset;
  rtag_t                                       tag_in;
  logic                                        tag_push;
  rtag_t                                       tag_head;
  logic                                        tag_pop;
  logic    [  TAG_COUNT_W-1:0]                 tag_count;
  // verilator lint_off UNUSEDSIGNAL
  // FIFO flags are read only by the bound checker.
  logic                                        tag_ready;
  logic                                        tag_valid;
  // verilator lint_on UNUSEDSIGNAL

  logic                                        burst_head_valid_q;
  rburst_t                                     burst_head_q;
  logic                                        burst_tail_valid_q;
  rburst_t                                     burst_tail_q;
  logic    [    NUM_PHASE-1:0]                 expect_mask;
  logic    [      NUM_REQ-1:0]                 rd_done_d;
  logic    [      NUM_REQ-1:0]                 rd_done_q;

  logic    [    NUM_PHASE-1:0]                 pin_valid_q;
  logic    [    NUM_PHASE-1:0][DFI_DATA_W-1:0] pin_data_q;
  logic    [    NUM_PHASE-1:0]                 pin_expect_q;
  logic                                        capture_head_valid_q;
  rburst_t                                     capture_head_q;
  logic                                        capture_tail_valid_q;
  rburst_t                                     capture_tail_q;
  logic    [    NUM_PHASE-1:0][DFI_DATA_W-1:0] part_data_q;
  logic                                        part_ok_q;
  logic                                        part_load;
  logic                                        part_ok_d;

  logic                                        line_complete;
  rburst_t                                     line_tag;
  logic    [    NUM_PHASE-1:0][DFI_DATA_W-1:0] line_merged;
  logic                                        line_ok;
  logic    [       LINE_W-1:0]                 line_data;
  logic                                        stray_d;

  logic                                        rline_valid_q;
  logic    [        REQ_W-1:0]                 rline_req_q;
  logic    [    BUF_IDX_W-1:0]                 rline_buf_idx_q;
  logic                                        rline_err_q;
  logic    [       LINE_W-1:0]                 rline_data_q;
  logic                                        rd_stray_q;

  // find the RD on the issue bus, at most one per cycle
  always_comb begin
    rd_issue_valid   = 1'b0;
    rd_issue_phase   = '0;
    rd_issue_req     = '0;
    rd_issue_buf_idx = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (sched_issue[p].valid && (sched_issue[p].cmd == CMD_RD)) begin
        rd_issue_valid   = 1'b1;
        rd_issue_phase   = PHASE_W'(p);
        rd_issue_req     = sched_issue[p].req;
        rd_issue_buf_idx = sched_issue[p].buf_idx;
      end
    end
  end

  // schedule the enable start, counted from the cycle after next
  assign en_idx = EN_IDX_W'(rd_issue_phase) + cfg_dfi_timing.trddata_en - EN_IDX_W'(LEAD_CLOCKS);

  always_comb begin
    en_future_d = en_future_q >> NUM_PHASE;
    for (int unsigned k = 0; k < EN_FUTURE_LEN; k++) begin
      if (rd_issue_valid && (en_idx == EN_IDX_W'(k))) begin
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
      stamp_q     <= '0;
    end else begin
      en_future_q <= en_future_d;
      en_now_q    <= en_future_q[NUM_PHASE-1:0];
      en_q        <= en_d;
      stamp_q     <= stamp_q + 1'b1;
    end
  end

  // Tag the RD with the cycle before its first data clock, so the head
  // compare runs one cycle ahead and the burst registers load on time.
  assign rd_offset = OFFSET_W'(rd_issue_phase) + OFFSET_W'(cfg_dfi_timing.trddata_en)
      + OFFSET_W'(cfg_dfi_timing.tphy_rdlat);
  assign tag_push = rd_issue_valid;
  assign tag_in = '{
          req: rd_issue_req,
          buf_idx: rd_issue_buf_idx,
          due: stamp_q + STAMP_W'(rd_offset >> PHASE_W) - 1'b1,
          phase: rd_offset[PHASE_W-1:0]
      };

  bfy_fifo #(
      .WIDTH($bits(rtag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(tag_push),
      .wr_ready(tag_ready),
      .wr_data (tag_in),
      .rd_valid(tag_valid),
      .rd_ready(tag_pop),
      .rd_data (tag_head),
      .count   (tag_count)
  );

  assign tag_pop = tag_valid && (tag_head.due == stamp_q);

  // signal completion in the cycle of clock X + 3
  always_comb begin
    rd_done_d = '0;
    if (tag_pop && (tag_head.phase == '0)) begin
      rd_done_d[tag_head.req] = 1'b1;
    end else if (burst_head_valid_q && (burst_head_q.phase != '0)) begin
      rd_done_d[burst_head_q.req] = 1'b1;
    end
  end

  // track the bursts on the data pins this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head_valid_q <= 1'b0;
      burst_head_q       <= '0;
      burst_tail_valid_q <= 1'b0;
      burst_tail_q       <= '0;
      rd_done_q          <= '0;
    end else begin
      burst_head_valid_q <= tag_pop;
      burst_tail_valid_q <= burst_head_valid_q && (burst_head_q.phase != '0);
      rd_done_q          <= rd_done_d;
      if (tag_pop) begin
        burst_head_q <= '{req: tag_head.req, buf_idx: tag_head.buf_idx, phase: tag_head.phase};
      end
      if (burst_head_valid_q) begin
        burst_tail_q <= burst_head_q;
      end
    end
  end

  // mark the clocks at which data is expected
  always_comb begin
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      expect_mask[q] = (burst_head_valid_q && (PHASE_W'(q) >= burst_head_q.phase))
          || (burst_tail_valid_q && (PHASE_W'(q) < burst_tail_q.phase));
    end
  end

  // Register the pins before any use. Valid is masked here, in the cycle it
  // is on DFI, so data before initialization has completed never counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_valid_q          <= '0;
      pin_expect_q         <= '0;
      capture_head_valid_q <= 1'b0;
      capture_head_q       <= '0;
      capture_tail_valid_q <= 1'b0;
      capture_tail_q       <= '0;
    end else begin
      pin_valid_q          <= dfi_rddata_valid & {NUM_PHASE{regs_init_done}};
      pin_expect_q         <= expect_mask;
      capture_head_valid_q <= burst_head_valid_q;
      capture_tail_valid_q <= burst_tail_valid_q;
      if (burst_head_valid_q) begin
        capture_head_q <= burst_head_q;
      end
      if (burst_tail_valid_q) begin
        capture_tail_q <= burst_tail_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    pin_data_q <= dfi_rddata;
  end

  // keep the first part of a burst that straddles two cycles
  assign part_load = capture_head_valid_q && (capture_head_q.phase != '0);

  always_comb begin
    part_ok_d = 1'b1;
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      if (PHASE_W'(q) >= capture_head_q.phase) begin
        part_ok_d = part_ok_d && pin_valid_q[q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_ok_q <= 1'b0;
    end else if (part_load) begin
      part_ok_q <= part_ok_d;
    end
  end

  always_ff @(posedge clk) begin
    if (part_load) begin
      part_data_q <= pin_data_q;
    end
  end

  // Assemble the completed line. A straddling burst and a burst that starts
  // at phase 0 never complete in one cycle, so one merge serves both.
  always_comb begin
    line_complete = 1'b0;
    line_tag      = capture_head_q;
    line_ok       = &pin_valid_q;
    line_merged   = pin_data_q;
    if (capture_tail_valid_q) begin
      line_complete = 1'b1;
      line_tag      = capture_tail_q;
      line_ok       = part_ok_q;
      for (int unsigned q = 0; q < NUM_PHASE; q++) begin
        if (PHASE_W'(q) >= capture_tail_q.phase) begin
          line_merged[q] = part_data_q[q];
        end else begin
          line_ok = line_ok && pin_valid_q[q];
        end
      end
    end else if (capture_head_valid_q && (capture_head_q.phase == '0)) begin
      line_complete = 1'b1;
    end
  end

  // put chunk i of the line at clock X + i
  always_comb begin
    for (int unsigned i = 0; i < NUM_PHASE; i++) begin
      logic [PHASE_W-1:0] phase;
      phase = line_tag.phase + PHASE_W'(i);
      line_data[i*DFI_DATA_W+:DFI_DATA_W] = line_ok ? line_merged[phase] : '0;
    end
  end

  assign stray_d = |(pin_valid_q & ~pin_expect_q);

  // present the line and the error pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rline_valid_q   <= 1'b0;
      rline_req_q     <= '0;
      rline_buf_idx_q <= '0;
      rline_err_q     <= 1'b0;
      rd_stray_q      <= 1'b0;
    end else begin
      rline_valid_q <= line_complete;
      rd_stray_q    <= stray_d;
      if (line_complete) begin
        rline_req_q     <= line_tag.req;
        rline_buf_idx_q <= line_tag.buf_idx;
        rline_err_q     <= !line_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_complete) begin
      rline_data_q <= line_data;
    end
  end

  assign dfi_rddata_en = en_q;
  assign rdp_port_rline = '{
          valid: rline_valid_q,
          req: rline_req_q,
          buf_idx: rline_buf_idx_q,
          err: rline_err_q,
          data: rline_data_q
      };
  assign rdp_mon_rd_done = rd_done_q;
  assign rdp_regs_rd_missing = rline_valid_q && rline_err_q;
  assign rdp_regs_rd_stray = rd_stray_q;

  assign rdp_regs_idle = !rd_issue_valid && (tag_count == '0) && (en_future_q == '0)
      && (en_now_q == '0) && (en_q == '0) && !burst_head_valid_q && !burst_tail_valid_q
      && !capture_head_valid_q && !capture_tail_valid_q && !rline_valid_q;

endmodule
