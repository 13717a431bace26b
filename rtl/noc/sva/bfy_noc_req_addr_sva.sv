// Checker for bfy_noc_req_addr

module bfy_noc_req_addr_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P        = NOC_NUM_CH,
    parameter  int unsigned OUTSTANDING_P = NOC_RD_OUTSTANDING,
    localparam int unsigned CONN_W        = (CONN_P > 1) ? $clog2(CONN_P) : 1,
    localparam int unsigned COUNT_W       = $clog2(OUTSTANDING_P + 1),
    localparam int unsigned NUM_ID        = 2 ** NOC_ID_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             req_addr_valid,
    input logic                             addr_req_ready,
    input logic                             ni_addr_open,
    input logic                             addr_ni_take,
    input logic [  CONN_W-1:0]              addr_ni_take_chan,
    input logic                             ni_addr_done_valid,
    input logic [NOC_ID_W-1:0]              ni_addr_done_id,
    input logic [  CONN_P-1:0]              addr_inj_head_valid,
    input logic [  CONN_P-1:0]              inj_addr_head_pop,
    input logic [  CONN_P-1:0]              queue_ready,
    input logic                             addr_ni_idle,
    input logic [ COUNT_W-1:0]              total_q,
    input logic [  NUM_ID-1:0][COUNT_W-1:0] id_count_q
);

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

  localparam int unsigned SUM_W = NOC_ID_W + COUNT_W;

  logic [SUM_W-1:0] id_sum;

  // add the per-ID counts
  always_comb begin
    id_sum = '0;
    for (int unsigned id = 0; id < NUM_ID; id++) begin
      id_sum = id_sum + SUM_W'(id_count_q[id]);
    end
  end

  a_total_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      total_q <= COUNT_W'(OUTSTANDING_P));

  a_total_is_id_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) SUM_W'(total_q) == id_sum);

  a_take_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      addr_ni_take == (req_addr_valid && addr_req_ready));

  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !ni_addr_open |-> !addr_req_ready);

  // a completion always has its burst counted
  a_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_addr_done_valid |-> (total_q != '0) && (id_count_q[ni_addr_done_id] != '0));

  // source queues never overflow, pops only at a head
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      addr_ni_take |-> queue_ready[addr_ni_take_chan]);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      (inj_addr_head_pop & ~addr_inj_head_valid) == '0);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      addr_ni_idle |-> (total_q == '0) && (addr_inj_head_valid == '0));

endmodule

bind bfy_noc_req_addr bfy_noc_req_addr_sva #(
    .CONN_P       (CONN_P),
    .OUTSTANDING_P(OUTSTANDING_P)
) u_bfy_noc_req_addr_sva (.*);
