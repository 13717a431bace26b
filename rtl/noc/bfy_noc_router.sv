// NoC router

module bfy_noc_router
  import bfy_noc_pkg::*;
#(
    parameter int unsigned X_P = 0,
    parameter int unsigned Y_P = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // by input port, bfy_noc_port_e
    input  bfy_noc_flit_t [NOC_NUM_PORT-1:0] link_router_flit,
    // by output port, registered
    output bfy_noc_flit_t [NOC_NUM_PORT-1:0] router_link_flit,
    // collision in the cycle the output holds the winner
    output logic                             router_regs_coll,
    output logic          [  NOC_PORT_W-1:0] router_regs_coll_port,
    // no flit in any output register
    output logic                             router_regs_empty
);

  localparam logic [NOC_XY_W-1:0] ROUTER_X = NOC_XY_W'(X_P);
  localparam logic [NOC_XY_W-1:0] ROUTER_Y = NOC_XY_W'(Y_P);

  typedef logic [NOC_NUM_PORT-1:0] port_mask_t;
  typedef logic [NOC_FLIT_W-1:0] flit_bits_t;

  port_mask_t [NOC_NUM_PORT-1:0] in_out_request;
  port_mask_t [NOC_NUM_PORT-1:0] out_in_request;
  port_mask_t [NOC_NUM_PORT-1:0] out_in_grant;
  port_mask_t out_valid_d;
  port_mask_t out_coll_d;
  flit_bits_t [NOC_NUM_PORT-1:0] out_flit_d;
  logic coll_d;
  logic [NOC_PORT_W-1:0] coll_port_d;
  port_mask_t out_valid_q;
  bfy_noc_flit_t [NOC_NUM_PORT-1:0] out_flit_q;
  logic coll_q;
  logic [NOC_PORT_W-1:0] coll_port_q;

  // route every input
  always_comb begin
    for (int unsigned in_port = 0; in_port < NOC_NUM_PORT; in_port++) begin
      in_out_request[in_port] = '0;
      if (link_router_flit[in_port].valid) begin
        in_out_request[in_port][route_port(ROUTER_X, ROUTER_Y, link_router_flit[in_port].dst_x,
                                           link_router_flit[in_port].dst_y)] = 1'b1;
      end
    end
  end

  // grant the lowest input of every output
  always_comb begin
    for (int unsigned out_port = 0; out_port < NOC_NUM_PORT; out_port++) begin
      for (int unsigned in_port = 0; in_port < NOC_NUM_PORT; in_port++) begin
        out_in_request[out_port][in_port] = in_out_request[in_port][out_port];
      end
      out_in_grant[out_port] = out_in_request[out_port] & (~out_in_request[out_port] + 1'b1);
      out_valid_d[out_port]  = |out_in_request[out_port];
      out_coll_d[out_port]   = (out_in_request[out_port] & (out_in_request[out_port] - 1'b1)) != '0;
    end
  end

  // select the granted flit, AND-OR per output
  always_comb begin
    for (int unsigned out_port = 0; out_port < NOC_NUM_PORT; out_port++) begin
      out_flit_d[out_port] = '0;
      for (int unsigned in_port = 0; in_port < NOC_NUM_PORT; in_port++) begin
        out_flit_d[out_port] = out_flit_d[out_port]
            | (flit_bits_t'(link_router_flit[in_port]) & {NOC_FLIT_W{out_in_grant[out_port][in_port]}});
      end
    end
  end

  // report the lowest output that saw a collision
  always_comb begin
    coll_d = |out_coll_d;
    coll_port_d = '0;
    for (int unsigned out_port = NOC_NUM_PORT; out_port > 0; out_port--) begin
      if (out_coll_d[out_port-1]) begin
        coll_port_d = NOC_PORT_W'(out_port - 1);
      end
    end
  end

  // register valid bits and the collision report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      coll_q <= 1'b0;
      coll_port_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      coll_q <= coll_d;
      if (coll_d) begin
        coll_port_q <= coll_port_d;
      end
    end
  end

  // Load the flit fields only with a winner, so that an idle output keeps its
  // last contents behind a clear valid bit and the wide registers need no reset.
  for (genvar out_port = 0; out_port < NOC_NUM_PORT; out_port++) begin : g_out
    always_ff @(posedge clk) begin
      if (out_valid_d[out_port]) begin
        out_flit_q[out_port] <= bfy_noc_flit_t'(out_flit_d[out_port]);
      end
    end

    always_comb begin
      router_link_flit[out_port] = out_flit_q[out_port];
      router_link_flit[out_port].valid = out_valid_q[out_port];
    end
  end

  assign router_regs_coll = coll_q;
  assign router_regs_coll_port = coll_port_q;
  assign router_regs_empty = ~|out_valid_q;

endmodule
