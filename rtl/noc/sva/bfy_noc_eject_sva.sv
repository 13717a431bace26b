// Checker for bfy_noc_eject

module bfy_noc_eject_sva
  import bfy_noc_pkg::*;
#(
    parameter int unsigned NODE_P = 0,
    parameter int unsigned NX_P   = NOC_NX,
    parameter int unsigned NY_P   = NOC_NY
) (
    input bfy_noc_flit_t                     router_ej_flit,
    input logic                              ej_ni_write_valid,
    input logic             [NOC_PEER_W-1:0] ej_ni_write_peer,
    input logic             [           1:0] ej_ni_write_sub,
    input bfy_noc_payload_t                  ej_ni_write_payload,
    input logic                              ej_inj_credit_valid,
    input logic             [NOC_PEER_W-1:0] ej_inj_credit_peer,
    input bfy_noc_credits_t                  ej_inj_credits
);

  localparam logic IS_MEM = node_is_mem(NODE_P, NX_P, NY_P);
  localparam int unsigned NUM_NODE = NX_P * NY_P;
  localparam int unsigned CONN = IS_MEM ? NX_P * (NY_P - 1) : NX_P;
  localparam int unsigned RECEIVED_SUBS = IS_MEM ? NOC_REQ_SUBS : NOC_RSP_SUBS;
  localparam int unsigned RETURNED_SUBS = IS_MEM ? NOC_RSP_SUBS : NOC_REQ_SUBS;
  localparam logic [NOC_XY_W-1:0] NODE_X = NOC_XY_W'(NODE_P % NX_P);
  localparam logic [NOC_XY_W-1:0] NODE_Y = NOC_XY_W'(NODE_P / NX_P);

  function automatic logic kind_received(input bfy_noc_kind_e kind);
    if (IS_MEM) begin
      return (kind == KIND_AR) || (kind == KIND_AW) || (kind == KIND_W);
    end
    return (kind == KIND_R) || (kind == KIND_B);
  endfunction

  // The unit has no clock, so its checks are deferred immediate assertions.
  // Simulation starts from random state, so they wait until the router output
  // has been seen empty, which a reset ensures. Only this flag has an initial
  // value.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic source_other;
  logic credits_fit;

  always_latch begin
    if (!router_ej_flit.valid) begin
      armed = 1'b1;
    end
  end

  // the source is a node of the other kind inside the mesh
  assign source_other = (int'(router_ej_flit.src) < int'(NUM_NODE)) && (node_is_mem(
      32'(router_ej_flit.src), NX_P, NY_P
  ) != IS_MEM);

  always_comb begin
    credits_fit = 1'b1;
    for (int unsigned s = 0; s < NOC_MAX_SUBS; s++) begin
      if ((s >= RETURNED_SUBS) && (router_ej_flit.credits[s] != '0)) begin
        credits_fit = 1'b0;
      end
      if (int'(router_ej_flit.credits[s]) > int'(NOC_DST_DEPTH)) begin
        credits_fit = 1'b0;
      end
    end
  end

  always_comb begin
    if (armed && router_ej_flit.valid) begin
      // only flits addressed to this node arrive
      a_destination :
      assert final ((router_ej_flit.dst_x == NODE_X) && (router_ej_flit.dst_y == NODE_Y));

      a_source : assert final (source_other);

      a_kind :
      assert final ((router_ej_flit.kind == KIND_CREDIT) || kind_received(router_ej_flit.kind));

      // credits only for the sub-channels sent from here, within the depth
      a_credits : assert final (credits_fit);

      a_credit_only :
      assert final ((router_ej_flit.kind != KIND_CREDIT)
          || ((router_ej_flit.credits != '0) && (router_ej_flit.payload == '0)));

      // a payload flit is written to its connection and sub-channel
      a_write : assert final (ej_ni_write_valid == (router_ej_flit.kind != KIND_CREDIT));

      a_write_target :
      assert final (!ej_ni_write_valid || ((int'(ej_ni_write_peer) < int'(CONN))
          && (int'(ej_ni_write_sub) < int'(RECEIVED_SUBS))
          && (ej_ni_write_payload == router_ej_flit.payload)));

      a_credit_pass :
      assert final (ej_inj_credit_valid && (ej_inj_credit_peer == ej_ni_write_peer)
          && (ej_inj_credits == router_ej_flit.credits));
    end

    if (armed && !router_ej_flit.valid) begin
      // the other fields of an empty router output carry no meaning
      a_empty : assert final (!ej_ni_write_valid && !ej_inj_credit_valid);
    end
  end

endmodule

bind bfy_noc_eject bfy_noc_eject_sva #(
    .NODE_P(NODE_P),
    .NX_P  (NX_P),
    .NY_P  (NY_P)
) u_bfy_noc_eject_sva (.*);
