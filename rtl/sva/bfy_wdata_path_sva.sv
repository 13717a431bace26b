// Checker for bfy_wdata_path

module bfy_wdata_path_sva
  import bfy_pkg::*;
#(
    localparam bfy_dfi_timing_t TIMING_MAX = '1,
    localparam int QUEUE_DEPTH =
        (int'(NUM_PHASE) - 1 + int'(TIMING_MAX.tphy_wrlat) + int'(TIMING_MAX.tphy_wrdata))
        / int'(NUM_PHASE) - 1,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input bfy_dfi_timing_t                                     cfg_dfi_timing,
    input bfy_issue_t      [    NUM_PHASE-1:0]                 sched_issue,
    input logic            [      NUM_REQ-1:0]                 wdp_port_line_read,
    input logic            [    BUF_IDX_W-1:0]                 wdp_port_line_idx,
    input logic            [      NUM_REQ-1:0]                 wdp_port_wr_done,
    input logic            [    NUM_PHASE-1:0]                 dfi_wrdata_en,
    input logic            [    NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    input logic            [    NUM_PHASE-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,
    input logic                                                wdp_regs_idle,
    input logic                                                queue_push,
    input logic                                                queue_ready,
    input logic                                                queue_valid,
    input logic                                                queue_pop,
    input logic                                                read_direct,
    input logic            [QUEUE_COUNT_W-1:0]                 queue_count
);

  // Start checking after the first reset, because a simulation may begin
  // with random flop and pin values. Only this checker flag has an initial
  // value.
  logic reset_seen_q;
  logic checks_on;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_n && reset_seen_q;

  localparam int PHASES = NUM_PHASE;

  // History long enough for the last data clock at the field maxima.
  localparam int HIST_LEN = int'(TIMING_MAX.tphy_wrlat) + int'(TIMING_MAX.tphy_wrdata) + PHASES - 1;

  typedef struct packed {
    logic                 valid;
    logic [REQ_W-1:0]     req;
    logic [BUF_IDX_W-1:0] buf_idx;
  } wr_event_t;

  typedef wr_event_t [HIST_LEN-1:0] hist_t;

  // Entry j of the history is the WR at clock 4c - 1 - j, built here from
  // the issue bus alone so the checks below stay independent of the design.
  wr_event_t [NUM_PHASE-1:0] wr_now;
  hist_t hist_q;
  bfy_dfi_timing_t cfg_q;
  logic [NUM_PHASE-1:0] expect_en;
  logic [NUM_PHASE-1:0] expect_data;
  logic [NUM_REQ-1:0] expect_done;
  logic [NUM_REQ-1:0] expect_read;
  logic [BUF_IDX_W-1:0] expect_idx;
  logic [NUM_PHASE-1:0] burst_overlap;
  logic data_ahead;
  int wrlat;
  int data_lat;

  always_comb begin
    for (int p = 0; p < PHASES; p++) begin
      wr_now[p].valid   = sched_issue[p].valid && (sched_issue[p].cmd == CMD_WR);
      wr_now[p].req     = sched_issue[p].req;
      wr_now[p].buf_idx = sched_issue[p].buf_idx;
    end
  end

  // drop older history on a timing change, the design is idle then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
      cfg_q  <= '0;
    end else begin
      cfg_q  <= cfg_dfi_timing;
      hist_q <= hist_t'({hist_q[HIST_LEN-PHASES-1:0], wr_now[0], wr_now[1], wr_now[2], wr_now[3]});
      if (cfg_dfi_timing != cfg_q) begin
        hist_q[HIST_LEN-1:PHASES] <= '0;
      end
    end
  end

  // WR at clock 4c - 1 - j, with j = -1 - p for phase p of this cycle
  function automatic wr_event_t wr_at(input int j);
    wr_event_t event_at;
    event_at = '0;
    if (j < 0 && j >= -PHASES) begin
      event_at = wr_now[-1-j];
    end else if (j >= 0 && j < HIST_LEN) begin
      event_at = hist_q[j];
    end
    return event_at;
  endfunction

  // derive the expected pins, reads and completions
  always_comb begin
    wrlat         = int'(cfg_dfi_timing.tphy_wrlat);
    data_lat      = wrlat + int'(cfg_dfi_timing.tphy_wrdata);
    expect_en     = '0;
    expect_data   = '0;
    expect_done   = '0;
    expect_read   = '0;
    expect_idx    = '0;
    burst_overlap = '0;
    data_ahead    = 1'b0;
    for (int q = 0; q < PHASES; q++) begin
      int count;
      count = 0;
      for (int i = 0; i < PHASES; i++) begin
        if (wr_at(wrlat - 1 - q + i).valid) begin
          expect_en[q] = 1'b1;
        end
        if (wr_at(data_lat - 1 - q + i).valid) begin
          count++;
        end
      end
      expect_data[q]   = count > 0;
      burst_overlap[q] = count > 1;
    end
    for (int i = 0; i < PHASES; i++) begin
      wr_event_t slot_event;
      slot_event = wr_at(data_lat - 1 + i);
      if (slot_event.valid) begin
        expect_done[slot_event.req] = 1'b1;
      end

      // the line is read in the cycle two before its first data clock
      slot_event = wr_at(data_lat - 3 * PHASES + i);
      if (slot_event.valid) begin
        expect_read[slot_event.req] = 1'b1;
        expect_idx = slot_event.buf_idx;
      end
    end

    // a WR whose last data clock is in this cycle or later
    for (int j = -PHASES; j <= data_lat + PHASES - 2; j++) begin
      if (wr_at(j).valid) begin
        data_ahead = 1'b1;
      end
    end
  end

  // no two WRs within four clocks
  bfy_column_spacing_sva u_wr_spacing (
      .clk        (clk),
      .checks_on  (checks_on),
      .column_now ({wr_now[3].valid, wr_now[2].valid, wr_now[1].valid, wr_now[0].valid}),
      .column_prev({hist_q[0].valid, hist_q[1].valid, hist_q[2].valid})
  );

  // issue bus as the design expects it
  a_wrlat_min :
  assert property (@(posedge clk) disable iff (!checks_on)
      (wr_now != '0) |-> int'(cfg_dfi_timing.tphy_wrlat) >= int'(TPHY_WRLAT_MIN));

  a_cfg_stable_busy :
  assert property (@(posedge clk) disable iff (!checks_on) (cfg_dfi_timing != cfg_q) |-> $past(
      wdp_regs_idle
  ));

  // tag queue never overflows or underflows, and one read per cycle
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) queue_push |-> queue_ready);

  a_queue_pop_valid :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop |-> queue_valid);

  a_read_one_source :
  assert property (@(posedge clk) disable iff (!checks_on) !(queue_pop && read_direct));

  // line read two cycles before its first data clock
  a_read_time :
  assert property (@(posedge clk) disable iff (!checks_on) wdp_port_line_read == expect_read);

  a_read_idx :
  assert property (@(posedge clk) disable iff (!checks_on)
      (wdp_port_line_read != '0) |-> wdp_port_line_idx == expect_idx);

  // exactly four enable clocks per WR at tphy_wrlat
  a_en_runs :
  assert property (@(posedge clk) disable iff (!checks_on) dfi_wrdata_en == expect_en);

  // no two data bursts share a clock, and idle clocks carry zeros
  a_burst_no_overlap :
  assert property (@(posedge clk) disable iff (!checks_on) burst_overlap == '0);

  for (genvar q = 0; q < NUM_PHASE; q++) begin : g_phase
    a_data_zero_idle :
    assert property (@(posedge clk) disable iff (!checks_on)
        !expect_data[q] |-> (dfi_wrdata[q] == '0) && (dfi_wrdata_mask[q] == '0));
  end

  // completion in the cycle of the last data clock
  a_done_time :
  assert property (@(posedge clk) disable iff (!checks_on) wdp_port_wr_done == expect_done);

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(wdp_port_wr_done));

  // idle only from the cycle after the last data clock
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
      wdp_regs_idle |-> (dfi_wrdata_en == '0) && (wdp_port_wr_done == '0) && (queue_count == '0));

  a_idle_after_data :
  assert property (@(posedge clk) disable iff (!checks_on) wdp_regs_idle |-> !data_ahead);

endmodule

bind bfy_wdata_path bfy_wdata_path_sva u_bfy_wdata_path_sva (.*);
