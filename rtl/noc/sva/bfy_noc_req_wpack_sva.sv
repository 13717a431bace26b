// Checker for bfy_noc_req_wpack

module bfy_noc_req_wpack_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NUM_CH,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ni_wpack_aw_take,
    input logic                                wpack_ni_aw_ready,
    input logic                                req_wpack_valid,
    input logic                                wpack_req_ready,
    input logic                                req_wpack_last,
    input logic                                wpack_ni_pending,
    input logic           [        CONN_P-1:0] wpack_inj_head_valid,
    input logic           [        CONN_P-1:0] inj_wpack_head_pop,
    input logic           [        CONN_P-1:0] queue_ready,
    input logic           [        CONN_W-1:0] route_head,
    input logic                                route_valid,
    input logic                                take,
    input logic                                flit_end,
    input bfy_noc_wdata_t                      flit,
    input logic           [NOC_BEAT_CNT_W-1:0] held_count_q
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

  logic pad_zero;

  // beats above the count are zero
  always_comb begin
    pad_zero = 1'b1;
    for (int unsigned beat = 1; beat < NOC_FLIT_BEATS; beat++) begin
      if ((NOC_BEAT_CNT_W'(beat) > flit.count) && (flit.beat[beat] != '0)) begin
        pad_zero = 1'b0;
      end
    end
  end

  // route queue never overflows
  a_route_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_wpack_aw_take |-> wpack_ni_aw_ready);

  // W only behind an accepted AW
  a_w_needs_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      wpack_req_ready |-> route_valid && wpack_ni_pending);

  a_take_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      take == (req_wpack_valid && wpack_req_ready));

  // a flit closes at the fourth beat or WLAST and never overflows its queue
  a_flit_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      take |-> flit_end == (req_wpack_last || (held_count_q == NOC_BEAT_CNT_W'(NOC_FLIT_BEATS - 1))));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      take && flit_end |-> queue_ready[route_head]);

  a_flit_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      take && flit_end |-> (flit.count == held_count_q) && (flit.last == req_wpack_last) && pad_zero);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      (inj_wpack_head_pop & ~wpack_inj_head_valid) == '0);

endmodule

bind bfy_noc_req_wpack bfy_noc_req_wpack_sva #(.CONN_P(CONN_P)) u_bfy_noc_req_wpack_sva (.*);
