// Checker for bfy_wdata_path

module bfy_wdata_path_sva
  import bfy_pkg::*;
#(
    localparam bfy_dfi_timing_t TIMING_MAX = '1,
    localparam int QUEUE_DEPTH =
        (int'(TIMING_MAX.tphy_wrlat) + int'(TIMING_MAX.tphy_wrdata) + int'(NUM_PHASE) - 1)
        / int'(NUM_PHASE),
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input bfy_dfi_timing_t                     cfg_dfi_timing,
    input bfy_issue_t      [    NUM_PHASE-1:0] sched_issue,
    input bfy_wstage_t     [      NUM_REQ-1:0] port_wdp_wstage,
    input logic            [      NUM_REQ-1:0] wdp_port_wstage_take,
    input logic            [      NUM_REQ-1:0] wdp_port_wr_done,
    input logic            [    NUM_PHASE-1:0] dfi_wrdata_en,
    input logic                                wdp_regs_idle,
    input logic                                queue_push,
    input logic                                queue_ready,
    input logic                                queue_valid,
    input logic                                queue_pop,
    input logic            [QUEUE_COUNT_W-1:0] queue_count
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
    logic             valid;
    logic [REQ_W-1:0] req;
  } wr_event_t;

  typedef wr_event_t [HIST_LEN-1:0] hist_t;

  // Entry j of the history is the WR at clock 4c - 1 - j, built here from
  // the issue bus alone so the checks below stay independent of the design.
  wr_event_t [NUM_PHASE-1:0] wr_now;
  hist_t hist_q;
  bfy_dfi_timing_t cfg_q;
  logic [NUM_PHASE-1:0] expect_en;
  logic [NUM_REQ-1:0] expect_done;
  logic expect_pop;
  logic [NUM_PHASE-1:0] burst_overlap;
  logic wr_spacing_ok;
  int wrlat;
  int data_lat;

  always_comb begin
    for (int p = 0; p < PHASES; p++) begin
      wr_now[p].valid = sched_issue[p].valid && (sched_issue[p].cmd == CMD_WR);
      wr_now[p].req   = sched_issue[p].req;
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

  // derive the expected pins from the history
  always_comb begin
    wrlat         = int'(cfg_dfi_timing.tphy_wrlat);
    data_lat      = wrlat + int'(cfg_dfi_timing.tphy_wrdata);
    expect_en     = '0;
    expect_done   = '0;
    expect_pop    = 1'b0;
    burst_overlap = '0;
    for (int q = 0; q < PHASES; q++) begin
      int count;
      count = 0;
      for (int i = 0; i < PHASES; i++) begin
        int j;
        j = wrlat - 1 - q + i;
        if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
          expect_en[q] = 1'b1;
        end
        j = data_lat - 1 - q + i;
        if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
          count++;
        end
      end
      burst_overlap[q] = count > 1;
    end
    for (int i = 0; i < PHASES; i++) begin
      int j;
      j = data_lat - 1 + i;
      if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
        expect_done[hist_q[j].req] = 1'b1;
      end
      j = data_lat - 2 * PHASES + i;
      if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
        expect_pop = 1'b1;
      end
    end
  end

  // look for two WRs within four clocks
  always_comb begin
    logic [2*NUM_PHASE-2:0] window;
    window = {
      wr_now[3].valid,
      wr_now[2].valid,
      wr_now[1].valid,
      wr_now[0].valid,
      hist_q[0].valid,
      hist_q[1].valid,
      hist_q[2].valid
    };
    wr_spacing_ok = 1'b1;
    for (int k = 0; k < PHASES; k++) begin
      if ($countones(window[k+:NUM_PHASE]) > 1) begin
        wr_spacing_ok = 1'b0;
      end
    end
  end

  // issue bus as the design expects it
  a_wr_spacing :
  assert property (@(posedge clk) disable iff (!checks_on) wr_spacing_ok);

  a_wrlat_min :
  assert property (@(posedge clk) disable iff (!checks_on)
      (|wdp_port_wstage_take) |-> int'(cfg_dfi_timing.tphy_wrlat) >= int'(TPHY_WRLAT_MIN));

  a_cfg_stable_busy :
  assert property (@(posedge clk) disable iff (!checks_on) (cfg_dfi_timing != cfg_q) |-> $past(
      wdp_regs_idle
  ));

  // staged line present when taken
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(wdp_port_wstage_take));

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_take_staged :
    assert property (@(posedge clk) disable iff (!checks_on)
        wdp_port_wstage_take[r] |-> port_wdp_wstage[r].valid);
  end

  // queue never overflows or underflows
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) queue_push |-> queue_ready);

  a_queue_pop_valid :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop |-> queue_valid);

  a_queue_pop_time :
  assert property (@(posedge clk) disable iff (!checks_on) queue_pop == expect_pop);

  // exactly four enable clocks per WR at tphy_wrlat
  a_en_runs :
  assert property (@(posedge clk) disable iff (!checks_on) dfi_wrdata_en == expect_en);

  // no two data bursts share a clock
  a_burst_no_overlap :
  assert property (@(posedge clk) disable iff (!checks_on) burst_overlap == '0);

  // completion in the cycle of the last data clock
  a_done_time :
  assert property (@(posedge clk) disable iff (!checks_on) wdp_port_wr_done == expect_done);

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(wdp_port_wr_done));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
      wdp_regs_idle |-> (dfi_wrdata_en == '0) && (wdp_port_wr_done == '0) && (queue_count == '0));

endmodule

bind bfy_wdata_path bfy_wdata_path_sva u_bfy_wdata_path_sva (.*);
