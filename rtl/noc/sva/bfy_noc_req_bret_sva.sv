// Checker for bfy_noc_req_bret

module bfy_noc_req_bret_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NUM_CH,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ej_bret_write_valid,
    input logic [    CONN_W-1:0] ej_bret_write_chan,
    input logic                  bret_req_valid,
    input logic                  req_bret_ready,
    input logic [  NOC_ID_W-1:0] bret_req_id,
    input logic [NOC_RESP_W-1:0] bret_req_resp,
    input logic [    CONN_P-1:0] bret_inj_free,
    input logic [    CONN_P-1:0] buf_ready,
    input logic [    CONN_P-1:0] buf_valid,
    input logic [    CONN_W-1:0] pick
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

  // credits keep every B buffer within its depth
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_bret_write_valid |-> buf_ready[ej_bret_write_chan]);

  a_pick_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      bret_req_valid |-> buf_valid[pick]);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      bret_req_valid && !req_bret_ready |=> bret_req_valid && $stable(
      {pick, bret_req_id, bret_req_resp}
  ));

  a_free_at_take :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      bret_inj_free == (bret_req_valid && req_bret_ready ? CONN_P'(1) << pick : '0));

endmodule

bind bfy_noc_req_bret bfy_noc_req_bret_sva #(.CONN_P(CONN_P)) u_bfy_noc_req_bret_sva (.*);
