// Checker for bfy_noc_ni_mem

module bfy_noc_ni_mem_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P   = NOC_NX,
    parameter  int unsigned NY_P   = NOC_NY,
    localparam int unsigned CONN_P = NX_P * (NY_P - 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    ej_ni_write_valid,
    input logic [NOC_PEER_W-1:0]                   ej_ni_write_peer,
    input logic [           1:0]                   ej_ni_write_sub,
    input logic                                    ej_inj_credit_valid,
    input logic [NOC_PEER_W-1:0]                   ej_inj_credit_peer,
    input logic [    CONN_P-1:0][NOC_RSP_SUBS-1:0] ni_inj_head_valid,
    input logic [    CONN_P-1:0][NOC_RSP_SUBS-1:0] inj_ni_head_pop,
    input logic [    CONN_P-1:0]                   conn_ni_idle,
    input logic                                    inj_ni_idle,
    input logic                                    ni_regs_idle,
    input logic [    CONN_P-1:0]                   ni_mem_awvalid,
    input logic [    CONN_P-1:0]                   ni_mem_wvalid,
    input logic [    CONN_P-1:0]                   ni_mem_arvalid,
    input logic [    CONN_P-1:0]                   ni_mem_bready,
    input logic [    CONN_P-1:0]                   ni_mem_rready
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

  // arriving flits name a request sub-channel and a connection
  a_write_sub :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_ni_write_valid |-> ej_ni_write_sub != 2'(NOC_REQ_SUBS));

  a_credit_peer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_ni_write_valid && ej_inj_credit_valid |-> ej_inj_credit_peer == ej_ni_write_peer);

  if (CONN_P < (1 << NOC_PEER_W)) begin : g_peer_range
    a_write_peer :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        ej_ni_write_valid |-> ej_ni_write_peer < NOC_PEER_W'(CONN_P));
  end

  // at most one head popped per cycle, and only a head
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $onehot0(inj_ni_head_pop));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      (inj_ni_head_pop & ~ni_inj_head_valid) == '0);

  // idle needs every master and the inject unit idle
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_regs_idle == (inj_ni_idle && (&conn_ni_idle)));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_regs_idle |-> (ni_mem_awvalid | ni_mem_wvalid | ni_mem_arvalid) == '0);

  // nothing valid or ready on any master in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!armed_q)
      !rst_n |-> (ni_mem_awvalid | ni_mem_wvalid | ni_mem_arvalid
      | ni_mem_bready | ni_mem_rready) == '0);

endmodule

bind bfy_noc_ni_mem bfy_noc_ni_mem_sva #(
    .NX_P(NX_P),
    .NY_P(NY_P)
) u_bfy_noc_ni_mem_sva (.*);
