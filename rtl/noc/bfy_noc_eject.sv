// NoC eject unit

module bfy_noc_eject
  import bfy_noc_pkg::*;
#(
    parameter int unsigned NODE_P = 0,
    parameter int unsigned NX_P   = NOC_NX,
    parameter int unsigned NY_P   = NOC_NY
) (
    // router local output register
    // The destination coordinates are the router's to check, not this unit's.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_noc_flit_t router_ej_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // destination buffer write, this cycle
    // a flit with payload (not credit-only)
    output logic                              ej_ni_write_valid,
    // connection of this NI (channel or requestor of the source node)
    output logic             [NOC_PEER_W-1:0] ej_ni_write_peer,
    // received sub-channel: AR 0, AW 1, W 2 at a memory NI; R 0, B 1 at a requestor NI
    output logic             [           1:0] ej_ni_write_sub,
    output bfy_noc_payload_t                  ej_ni_write_payload,

    // credits to the inject unit of this node
    output logic                              ej_inj_credit_valid,
    output logic             [NOC_PEER_W-1:0] ej_inj_credit_peer,
    output bfy_noc_credits_t                  ej_inj_credits
);

  localparam logic IS_MEM = node_is_mem(NODE_P, NX_P, NY_P);
  localparam int unsigned NUM_NODE = NX_P * NY_P;

  typedef logic [NUM_NODE-1:0][NOC_PEER_W-1:0] node_peer_t;

  // connection index of every node as a source
  function automatic node_peer_t peer_of_node();
    node_peer_t peer;
    for (int unsigned n = 0; n < NUM_NODE; n++) begin
      peer[n] = NOC_PEER_W'(node_unit(n, NX_P, NY_P));
    end
    return peer;
  endfunction

  localparam node_peer_t NODE_PEER = peer_of_node();

  logic [NOC_PEER_W-1:0] source_peer;
  logic                  payload_kind;
  logic [           1:0] kind_sub;

  // look up the connection of the source node
  always_comb begin
    source_peer = '0;
    for (int unsigned n = 0; n < NUM_NODE; n++) begin
      if (router_ej_flit.src == NOC_NODE_W'(n)) begin
        source_peer = NODE_PEER[n];
      end
    end
  end

  // map the kind to a received sub-channel
  if (IS_MEM) begin : g_mem
    assign payload_kind = (router_ej_flit.kind == KIND_AR) || (router_ej_flit.kind == KIND_AW)
        || (router_ej_flit.kind == KIND_W);
    assign kind_sub = (router_ej_flit.kind == KIND_AW) ? 2'(SUB_AW)
        : (router_ej_flit.kind == KIND_W) ? 2'(SUB_W) : 2'(SUB_AR);
  end else begin : g_req
    assign payload_kind = (router_ej_flit.kind == KIND_R) || (router_ej_flit.kind == KIND_B);
    assign kind_sub = (router_ej_flit.kind == KIND_B) ? 2'(SUB_B) : 2'(SUB_R);
  end

  // write the buffer and hand over the credits
  assign ej_ni_write_valid   = router_ej_flit.valid && payload_kind;
  assign ej_ni_write_peer    = source_peer;
  assign ej_ni_write_sub     = kind_sub;
  assign ej_ni_write_payload = router_ej_flit.payload;

  assign ej_inj_credit_valid = router_ej_flit.valid;
  assign ej_inj_credit_peer  = source_peer;
  assign ej_inj_credits      = router_ej_flit.credits;

endmodule
