// Checker for bfy_noc_req_rret

module bfy_noc_req_rret_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NUM_CH,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ej_rret_write_valid,
    input logic           [        CONN_W-1:0] ej_rret_write_chan,
    input logic                                rret_req_valid,
    input logic                                req_rret_ready,
    input logic           [      NOC_ID_W-1:0] rret_req_id,
    input logic           [    NOC_DATA_W-1:0] rret_req_data,
    input logic           [    NOC_RESP_W-1:0] rret_req_resp,
    input logic                                rret_req_last,
    input logic           [        CONN_P-1:0] rret_inj_free,
    input logic           [        CONN_P-1:0] buf_ready,
    input logic           [        CONN_P-1:0] buf_valid,
    input logic                                hold_q,
    input logic           [        CONN_W-1:0] pick,
    input logic           [NOC_BEAT_CNT_W-1:0] beat_q,
    // Beat data is checked end to end by the testbench.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_noc_rdata_t                      flit
    /* verilator lint_on UNUSEDSIGNAL */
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

  logic take;

  assign take = rret_req_valid && req_rret_ready;

  // credits keep every R buffer within its depth
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_rret_write_valid |-> buf_ready[ej_rret_write_chan]);

  // presented flit comes from a filled buffer, beat within its count
  a_pick_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rret_req_valid |-> buf_valid[pick] && (beat_q <= flit.count));

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rret_req_valid && !req_rret_ready |=> rret_req_valid && $stable(
      {pick, beat_q, rret_req_id, rret_req_data, rret_req_resp, rret_req_last}
  ));

  // beats of a flit on consecutive handshakes, then the port is free
  a_beat_next :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      take && (beat_q != flit.count) |=> hold_q && $stable(
      pick
  ) && (beat_q == $past(
      beat_q
  ) + 1'b1));

  a_free_at_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rret_inj_free == (take && (beat_q == flit.count) ? CONN_P'(1) << pick : '0));

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rret_req_valid |-> rret_req_last == (flit.last && (beat_q == flit.count)));

  a_port_free_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      take && (beat_q == flit.count) |=> !hold_q && (beat_q == '0));

endmodule

bind bfy_noc_req_rret bfy_noc_req_rret_sva #(.CONN_P(CONN_P)) u_bfy_noc_req_rret_sva (.*);
