// Checker for bfy_noc_router

module bfy_noc_router_sva
  import bfy_noc_pkg::*;
#(
    parameter int unsigned X_P = 0,
    parameter int unsigned Y_P = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input bfy_noc_flit_t [NOC_NUM_PORT-1:0] link_router_flit,
    input bfy_noc_flit_t [NOC_NUM_PORT-1:0] router_link_flit,
    input logic                             router_regs_coll,
    input logic          [  NOC_PORT_W-1:0] router_regs_coll_port,
    input logic                             router_regs_empty
);

  localparam logic [NOC_XY_W-1:0] ROUTER_X = NOC_XY_W'(X_P);
  localparam logic [NOC_XY_W-1:0] ROUTER_Y = NOC_XY_W'(Y_P);

  typedef logic [NOC_NUM_PORT-1:0] port_mask_t;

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

  // expected requests, winners and collisions, by output
  port_mask_t [NOC_NUM_PORT-1:0] out_request;
  bfy_noc_flit_t [NOC_NUM_PORT-1:0] out_winner;
  port_mask_t out_multi;
  logic [NOC_PORT_W-1:0] lowest_multi;
  port_mask_t out_valid;

  always_comb begin
    out_request = '0;
    out_winner = '0;
    out_multi = '0;
    lowest_multi = '0;
    for (int unsigned out_port = 0; out_port < NOC_NUM_PORT; out_port++) begin
      for (int unsigned in_port = NOC_NUM_PORT; in_port > 0; in_port--) begin
        if (link_router_flit[in_port-1].valid && route_port(
                ROUTER_X,
                ROUTER_Y,
                link_router_flit[in_port-1].dst_x,
                link_router_flit[in_port-1].dst_y
            ) == bfy_noc_port_e'(out_port)) begin
          out_request[out_port][in_port-1] = 1'b1;
          out_winner[out_port] = link_router_flit[in_port-1];
        end
      end
      out_multi[out_port] = $countones(out_request[out_port]) > 1;
    end
    for (int unsigned out_port = NOC_NUM_PORT; out_port > 0; out_port--) begin
      if (out_multi[out_port-1]) begin
        lowest_multi = NOC_PORT_W'(out_port - 1);
      end
    end
    for (int unsigned out_port = 0; out_port < NOC_NUM_PORT; out_port++) begin
      out_valid[out_port] = router_link_flit[out_port].valid;
    end
  end

  for (genvar out_port = 0; out_port < NOC_NUM_PORT; out_port++) begin : g_out
    // an output holds the flit of the lowest input routed to it, one cycle later
    a_winner_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        |out_request[out_port] |=> router_link_flit[out_port] == $past(
        out_winner[out_port]
    ));

    // an output holds nothing that no input routed to it
    a_no_flit_from_nowhere :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        !(|out_request[out_port]) |=> !router_link_flit[out_port].valid);
  end

  // a flit is dropped only with a collision report
  a_loss_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      |out_multi |=> router_regs_coll && router_regs_coll_port == $past(
      lowest_multi
  ));

  // no collision is reported without two flits for one output
  a_no_false_collision :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) router_regs_coll |-> $past(
      |out_multi
  ));

  // the empty status follows the output registers
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      router_regs_empty == (out_valid == '0));

  // reset leaves every output empty
  a_reset_empty :
  assert property (@(posedge clk) disable iff (!armed_q)
      !rst_n |-> out_valid == '0 && !router_regs_coll);

endmodule

bind bfy_noc_router bfy_noc_router_sva #(
    .X_P(X_P),
    .Y_P(Y_P)
) u_bfy_noc_router_sva (.*);
