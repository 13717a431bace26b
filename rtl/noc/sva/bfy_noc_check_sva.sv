// Checker for bfy_noc_check

module bfy_noc_check_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P       = NOC_NX,
    parameter  int unsigned NY_P       = NOC_NY,
    localparam int unsigned NUM_NODE_P = NX_P * NY_P
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                [NOC_PERIOD_W-1:0] regs_check_period,
    input logic                                   regs_check_start,
    input logic                                   check_regs_busy,
    input logic                                   check_regs_done,
    input logic                                   check_regs_pass,
    input bfy_noc_check_info_t                    check_regs_info,
    input logic                                   walk_q,
    input logic                                   coll_found_q,
    input bfy_noc_check_info_t                    coll_info_q
);

  localparam int unsigned NUM_CONN = NX_P * (NY_P - 1) * NX_P;
  localparam int unsigned COUNT_W = 12;
  localparam logic [NOC_PERIOD_W-1:0] PERIOD_MAX = NOC_PERIOD_W'(NOC_SLOTS);
  localparam logic [COUNT_W-1:0] NODES = COUNT_W'(NUM_NODE_P);

  // Simulation starts from random state, and the first edge can come before
  // the reset, so checks wait for the reset. Only this flag has an initial
  // value.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  // count the cycles since the last start
  logic started_q;
  logic [COUNT_W-1:0] elapsed_q;
  logic [COUNT_W-1:0] expected_q;
  logic [NOC_PERIOD_W-1:0] period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 1'b0;
      elapsed_q  <= '0;
      expected_q <= '0;
      period_q   <= '0;
    end else if (regs_check_start) begin
      started_q  <= 1'b1;
      elapsed_q  <= COUNT_W'(1);
      expected_q <= COUNT_W'(regs_check_period) * NODES + COUNT_W'(2'd2);
      period_q   <= regs_check_period;
    end else if (started_q && elapsed_q <= expected_q) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // the environment starts a walk only while idle and with a legal period
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      regs_check_start |-> !check_regs_busy);

  a_start_period :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      regs_check_start |-> regs_check_period != '0 && regs_check_period <= PERIOD_MAX);

  // busy for exactly P * nodes + 2 cycles from the cycle after the start
  a_busy_length :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_busy == (started_q && elapsed_q <= expected_q));

  // done pulses in the last busy cycle only
  a_done_last :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_done == (started_q && elapsed_q == expected_q));

  // the result changes only with the done pulse
  a_result_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !check_regs_done |=> (check_regs_done || ($stable(
      check_regs_pass
  ) && $stable(
      check_regs_info
  ))));

  // a pass names no case, a refusal names one
  a_pass_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_done |-> check_regs_pass == (check_regs_info.kind == CHECK_NONE));

  a_pass_info_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_done && check_regs_pass |-> check_regs_info == '0);

  // a collision names a walked slot, a router and an output
  a_collision_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_done && check_regs_info.kind == CHECK_COLLISION |->
      ({1'b0, check_regs_info.slot} < period_q)
      && (32'(check_regs_info.node) < NUM_NODE_P)
      && (32'(check_regs_info.port) < NOC_NUM_PORT)
      && (32'(check_regs_info.conn) < NUM_CONN));

  // a missing slot names a connection and nothing else
  a_missing_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_done && (check_regs_info.kind == CHECK_NO_REQUEST
      || check_regs_info.kind == CHECK_NO_RESPONSE) |->
      check_regs_info.slot == '0 && check_regs_info.node == '0 && check_regs_info.port == '0
      && (32'(check_regs_info.conn) < NUM_CONN));

  // the first collision of a walk is kept
  a_first_collision_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      coll_found_q && !regs_check_start |=> coll_found_q && $stable(
      coll_info_q
  ));

  // a walk that found a collision never passes
  a_collision_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      check_regs_done && coll_found_q |-> !check_regs_pass
      && check_regs_info == coll_info_q);

  // the walk reads entries only while busy
  a_walk_inside_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) walk_q |-> check_regs_busy);

endmodule

bind bfy_noc_check bfy_noc_check_sva #(
    .NX_P(NX_P),
    .NY_P(NY_P)
) u_bfy_noc_check_sva (.*);
