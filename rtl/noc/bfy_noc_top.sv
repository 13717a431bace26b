// Butterfly NoC top level

// The slot counters of the NIs are read only by the bound checker and by
// testbenches, so they are set but never used in this module.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on
module bfy_noc_top
  import bfy_pkg::APB_ADDR_W;
  import bfy_pkg::APB_DATA_W;
  import bfy_noc_pkg::*;
#(
    parameter int unsigned NX_P = NOC_NX,
    parameter int unsigned NY_P = NOC_NY,
    localparam int unsigned NUM_REQ_P = NX_P * (NY_P - 1),
    localparam int unsigned NUM_MST_P = NUM_REQ_P * NX_P
) (
    // core clock and reset
    input logic clk,
    input logic rst_n,

    // APB clock and reset
    input logic pclk,
    input logic presetn,

    // requestor ports, AXI4 slaves, index = requestor
    input  logic [NUM_REQ_P-1:0][   NOC_ID_W-1:0] req_awid,
    input  logic [NUM_REQ_P-1:0][ NOC_ADDR_W-1:0] req_awaddr,
    input  logic [NUM_REQ_P-1:0][  NOC_LEN_W-1:0] req_awlen,
    input  logic [NUM_REQ_P-1:0][ NOC_SIZE_W-1:0] req_awsize,
    input  logic [NUM_REQ_P-1:0][NOC_BURST_W-1:0] req_awburst,
    input  logic [NUM_REQ_P-1:0]                  req_awlock,
    input  logic [NUM_REQ_P-1:0][NOC_CACHE_W-1:0] req_awcache,
    input  logic [NUM_REQ_P-1:0][ NOC_PROT_W-1:0] req_awprot,
    input  logic [NUM_REQ_P-1:0][  NOC_QOS_W-1:0] req_awqos,
    input  logic [NUM_REQ_P-1:0]                  req_awvalid,
    output logic [NUM_REQ_P-1:0]                  req_awready,
    input  logic [NUM_REQ_P-1:0][ NOC_DATA_W-1:0] req_wdata,
    input  logic [NUM_REQ_P-1:0][ NOC_STRB_W-1:0] req_wstrb,
    input  logic [NUM_REQ_P-1:0]                  req_wlast,
    input  logic [NUM_REQ_P-1:0]                  req_wvalid,
    output logic [NUM_REQ_P-1:0]                  req_wready,
    output logic [NUM_REQ_P-1:0][   NOC_ID_W-1:0] req_bid,
    output logic [NUM_REQ_P-1:0][ NOC_RESP_W-1:0] req_bresp,
    output logic [NUM_REQ_P-1:0]                  req_bvalid,
    input  logic [NUM_REQ_P-1:0]                  req_bready,
    input  logic [NUM_REQ_P-1:0][   NOC_ID_W-1:0] req_arid,
    input  logic [NUM_REQ_P-1:0][ NOC_ADDR_W-1:0] req_araddr,
    input  logic [NUM_REQ_P-1:0][  NOC_LEN_W-1:0] req_arlen,
    input  logic [NUM_REQ_P-1:0][ NOC_SIZE_W-1:0] req_arsize,
    input  logic [NUM_REQ_P-1:0][NOC_BURST_W-1:0] req_arburst,
    input  logic [NUM_REQ_P-1:0]                  req_arlock,
    input  logic [NUM_REQ_P-1:0][NOC_CACHE_W-1:0] req_arcache,
    input  logic [NUM_REQ_P-1:0][ NOC_PROT_W-1:0] req_arprot,
    input  logic [NUM_REQ_P-1:0][  NOC_QOS_W-1:0] req_arqos,
    input  logic [NUM_REQ_P-1:0]                  req_arvalid,
    output logic [NUM_REQ_P-1:0]                  req_arready,
    output logic [NUM_REQ_P-1:0][   NOC_ID_W-1:0] req_rid,
    output logic [NUM_REQ_P-1:0][ NOC_DATA_W-1:0] req_rdata,
    output logic [NUM_REQ_P-1:0][ NOC_RESP_W-1:0] req_rresp,
    output logic [NUM_REQ_P-1:0]                  req_rlast,
    output logic [NUM_REQ_P-1:0]                  req_rvalid,
    input  logic [NUM_REQ_P-1:0]                  req_rready,

    // controller ports, AXI4 masters, index = channel * requestors + requestor
    output logic [NUM_MST_P-1:0][       NOC_ID_W-1:0] mem_awid,
    output logic [NUM_MST_P-1:0][NOC_CTRL_ADDR_W-1:0] mem_awaddr,
    output logic [NUM_MST_P-1:0][      NOC_LEN_W-1:0] mem_awlen,
    output logic [NUM_MST_P-1:0][     NOC_SIZE_W-1:0] mem_awsize,
    output logic [NUM_MST_P-1:0][    NOC_BURST_W-1:0] mem_awburst,
    output logic [NUM_MST_P-1:0]                      mem_awlock,
    output logic [NUM_MST_P-1:0][    NOC_CACHE_W-1:0] mem_awcache,
    output logic [NUM_MST_P-1:0][     NOC_PROT_W-1:0] mem_awprot,
    output logic [NUM_MST_P-1:0][      NOC_QOS_W-1:0] mem_awqos,
    output logic [NUM_MST_P-1:0]                      mem_awvalid,
    input  logic [NUM_MST_P-1:0]                      mem_awready,
    output logic [NUM_MST_P-1:0][     NOC_DATA_W-1:0] mem_wdata,
    output logic [NUM_MST_P-1:0][     NOC_STRB_W-1:0] mem_wstrb,
    output logic [NUM_MST_P-1:0]                      mem_wlast,
    output logic [NUM_MST_P-1:0]                      mem_wvalid,
    input  logic [NUM_MST_P-1:0]                      mem_wready,
    input  logic [NUM_MST_P-1:0][       NOC_ID_W-1:0] mem_bid,
    input  logic [NUM_MST_P-1:0][     NOC_RESP_W-1:0] mem_bresp,
    input  logic [NUM_MST_P-1:0]                      mem_bvalid,
    output logic [NUM_MST_P-1:0]                      mem_bready,
    output logic [NUM_MST_P-1:0][       NOC_ID_W-1:0] mem_arid,
    output logic [NUM_MST_P-1:0][NOC_CTRL_ADDR_W-1:0] mem_araddr,
    output logic [NUM_MST_P-1:0][      NOC_LEN_W-1:0] mem_arlen,
    output logic [NUM_MST_P-1:0][     NOC_SIZE_W-1:0] mem_arsize,
    output logic [NUM_MST_P-1:0][    NOC_BURST_W-1:0] mem_arburst,
    output logic [NUM_MST_P-1:0]                      mem_arlock,
    output logic [NUM_MST_P-1:0][    NOC_CACHE_W-1:0] mem_arcache,
    output logic [NUM_MST_P-1:0][     NOC_PROT_W-1:0] mem_arprot,
    output logic [NUM_MST_P-1:0][      NOC_QOS_W-1:0] mem_arqos,
    output logic [NUM_MST_P-1:0]                      mem_arvalid,
    input  logic [NUM_MST_P-1:0]                      mem_arready,
    input  logic [NUM_MST_P-1:0][       NOC_ID_W-1:0] mem_rid,
    input  logic [NUM_MST_P-1:0][     NOC_DATA_W-1:0] mem_rdata,
    input  logic [NUM_MST_P-1:0][     NOC_RESP_W-1:0] mem_rresp,
    input  logic [NUM_MST_P-1:0]                      mem_rlast,
    input  logic [NUM_MST_P-1:0]                      mem_rvalid,
    output logic [NUM_MST_P-1:0]                      mem_rready,

    // APB4 register port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // interrupt
    output logic irq
);

  localparam int unsigned NUM_NODE_P = NX_P * NY_P;
  localparam int unsigned NUM_CONN_P = NUM_REQ_P * NX_P;
  localparam int unsigned NUM_FLOW_P = 2 * NUM_CONN_P;

  // Ports open in the cycle in which the restarted slot counters read 0,
  // one cycle after the start pulse leaves its last stage.
  localparam int unsigned RUN_STAGES = NOC_START_STAGES + 1;

  // an absent neighbour sends no flit
  localparam bfy_noc_flit_t NO_FLIT = '0;

  // core reset release
  logic core_rst_n;

  bfy_reset_sync u_core_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // register bridge
  logic bridge_regs_req_valid;
  logic bridge_regs_req_write;
  logic [APB_ADDR_W-1:0] bridge_regs_req_addr;
  logic [APB_DATA_W-1:0] bridge_regs_req_wdata;
  logic [APB_DATA_W/8-1:0] bridge_regs_req_strb;
  logic [APB_DATA_W-1:0] regs_bridge_resp_rdata;
  logic regs_bridge_resp_err;

  // configuration and control
  bfy_noc_table_t [NUM_NODE_P-1:0] regs_noc_table;
  logic [NOC_PERIOD_W-1:0] regs_noc_period;
  logic [NOC_CHAN_POS_W-1:0] regs_noc_chan_pos;
  logic regs_noc_run;
  logic regs_noc_mon_en;
  logic [NUM_FLOW_P-1:0][NOC_LAT_W-1:0] regs_noc_bound;
  logic regs_check_start;
  logic regs_noc_start;

  // schedule checker
  logic check_regs_busy;
  logic check_regs_done;
  logic check_regs_pass;
  bfy_noc_check_info_t check_regs_info;

  // start and run toward the NIs
  logic [NOC_START_STAGES-1:0] start_stage_q;
  logic [RUN_STAGES-1:0] run_stage_q;
  logic regs_ni_start;
  logic regs_ni_run;

  // mesh links, by node and port
  bfy_noc_flit_t [NUM_NODE_P-1:0][NOC_NUM_PORT-1:0] link_router_flit;
  // Outputs toward the mesh edge carry nothing that XY routing sends there.
  /* verilator lint_off UNUSEDSIGNAL */
  bfy_noc_flit_t [NUM_NODE_P-1:0][NOC_NUM_PORT-1:0] router_link_flit;
  /* verilator lint_on UNUSEDSIGNAL */

  // status, collisions and monitor events
  logic [NUM_NODE_P-1:0] ni_regs_idle;
  logic [NUM_NODE_P-1:0] router_regs_empty;
  logic mesh_regs_idle;
  logic [NUM_NODE_P-1:0] router_regs_coll;
  logic [NUM_NODE_P-1:0][NOC_PORT_W-1:0] router_regs_coll_port;
  logic [NUM_FLOW_P-1:0] ni_regs_lat_valid;
  logic [NUM_FLOW_P-1:0][NOC_LAT_W-1:0] ni_regs_latency;
  logic [NUM_FLOW_P-1:0][1:0] ni_regs_viol_inc;

  // slot counters, seen only by the bound checker and testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_NODE_P-1:0][NOC_SLOT_W-1:0] ni_regs_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB bridge
  bfy_apb_bridge u_apb_bridge (
      .pclk                  (pclk),
      .presetn               (presetn),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .bridge_regs_req_valid (bridge_regs_req_valid),
      .bridge_regs_req_write (bridge_regs_req_write),
      .bridge_regs_req_addr  (bridge_regs_req_addr),
      .bridge_regs_req_wdata (bridge_regs_req_wdata),
      .bridge_regs_req_strb  (bridge_regs_req_strb),
      .regs_bridge_resp_rdata(regs_bridge_resp_rdata),
      .regs_bridge_resp_err  (regs_bridge_resp_err)
  );

  // register file
  bfy_noc_regs #(
      .NX_P(NX_P),
      .NY_P(NY_P)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .bridge_regs_req_valid (bridge_regs_req_valid),
      .bridge_regs_req_write (bridge_regs_req_write),
      .bridge_regs_req_addr  (bridge_regs_req_addr),
      .bridge_regs_req_wdata (bridge_regs_req_wdata),
      .bridge_regs_req_strb  (bridge_regs_req_strb),
      .regs_bridge_resp_rdata(regs_bridge_resp_rdata),
      .regs_bridge_resp_err  (regs_bridge_resp_err),
      .regs_noc_table        (regs_noc_table),
      .regs_noc_period       (regs_noc_period),
      .regs_noc_chan_pos     (regs_noc_chan_pos),
      .regs_noc_run          (regs_noc_run),
      .regs_noc_mon_en       (regs_noc_mon_en),
      .regs_noc_bound        (regs_noc_bound),
      .regs_check_start      (regs_check_start),
      .regs_noc_start        (regs_noc_start),
      .check_regs_busy       (check_regs_busy),
      .check_regs_done       (check_regs_done),
      .check_regs_pass       (check_regs_pass),
      .check_regs_info       (check_regs_info),
      .mesh_regs_idle        (mesh_regs_idle),
      .router_regs_coll      (router_regs_coll),
      .router_regs_coll_port (router_regs_coll_port),
      .ni_regs_lat_valid     (ni_regs_lat_valid),
      .ni_regs_latency       (ni_regs_latency),
      .ni_regs_viol_inc      (ni_regs_viol_inc),
      .irq                   (irq)
  );

  // schedule checker
  bfy_noc_check #(
      .NX_P(NX_P),
      .NY_P(NY_P)
  ) u_check (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_check_table (regs_noc_table),
      .regs_check_period(regs_noc_period),
      .regs_check_start (regs_check_start),
      .check_regs_busy  (check_regs_busy),
      .check_regs_done  (check_regs_done),
      .check_regs_pass  (check_regs_pass),
      .check_regs_info  (check_regs_info)
  );

  // Pass the start pulse through equal stages to every NI, and delay the
  // opening of the requestor ports to match. A stop closes them at once.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      start_stage_q <= '0;
      run_stage_q   <= '1;
    end else begin
      start_stage_q <= {start_stage_q[NOC_START_STAGES-2:0], regs_noc_start};
      run_stage_q   <= {run_stage_q[RUN_STAGES-2:0], regs_noc_run};
    end
  end

  assign regs_ni_start = start_stage_q[NOC_START_STAGES-1];
  assign regs_ni_run = regs_noc_run && run_stage_q[RUN_STAGES-1];

  // collect the idle status
  assign mesh_regs_idle = (&ni_regs_idle) && (&router_regs_empty);

  // one router and one NI per node
  for (genvar n = 0; n < NUM_NODE_P; n++) begin : g_node
    localparam int unsigned X = n % NX_P;
    localparam int unsigned Y = n / NX_P;
    localparam int unsigned UNIT = node_unit(n, NX_P, NY_P);

    logic [NOC_SLOT_W-1:0] inj_slot;

    // wire the router inputs to the neighbours' facing outputs
    if (X + 1 < NX_P) begin : g_east
      assign link_router_flit[n][PORT_EAST] = router_link_flit[node_index(X+1, Y, NX_P)][PORT_WEST];
    end else begin : g_east_edge
      assign link_router_flit[n][PORT_EAST] = NO_FLIT;
    end

    if (X > 0) begin : g_west
      assign link_router_flit[n][PORT_WEST] = router_link_flit[node_index(X-1, Y, NX_P)][PORT_EAST];
    end else begin : g_west_edge
      assign link_router_flit[n][PORT_WEST] = NO_FLIT;
    end

    if (Y + 1 < NY_P) begin : g_south
      assign link_router_flit[n][PORT_SOUTH] = router_link_flit[node_index(
          X, Y+1, NX_P
      )][PORT_NORTH];
    end else begin : g_south_edge
      assign link_router_flit[n][PORT_SOUTH] = NO_FLIT;
    end

    if (Y > 0) begin : g_north
      assign link_router_flit[n][PORT_NORTH] = router_link_flit[node_index(
          X, Y-1, NX_P
      )][PORT_SOUTH];
    end else begin : g_north_edge
      assign link_router_flit[n][PORT_NORTH] = NO_FLIT;
    end

    bfy_noc_router #(
        .X_P(X),
        .Y_P(Y)
    ) u_router (
        .clk                  (clk),
        .rst_n                (core_rst_n),
        .link_router_flit     (link_router_flit[n]),
        .router_link_flit     (router_link_flit[n]),
        .router_regs_coll     (router_regs_coll[n]),
        .router_regs_coll_port(router_regs_coll_port[n]),
        .router_regs_empty    (router_regs_empty[n])
    );

    assign ni_regs_slot[n] = inj_slot;

    if (node_is_mem(n, NX_P, NY_P)) begin : g_mem
      // the master ports of one channel are consecutive, by requestor
      localparam int unsigned MST_BASE = mst_index(0, UNIT, NUM_REQ_P);

      logic [NUM_REQ_P-1:0][NOC_LAT_W-1:0] regs_ni_bound;
      bfy_noc_lat_t ni_regs_lat;
      logic [NUM_REQ_P-1:0][1:0] node_viol_inc;

      // take the response flows of this channel, one per requestor
      for (genvar q = 0; q < NUM_REQ_P; q++) begin : g_flow
        localparam int unsigned FLOW = flow_index(conn_index(q, UNIT, NX_P), 1'b1, NUM_CONN_P);
        localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(q);

        assign regs_ni_bound[q] = regs_noc_bound[FLOW];
        assign ni_regs_lat_valid[FLOW] = ni_regs_lat.lat_valid && (ni_regs_lat.lat_peer == PEER);
        assign ni_regs_latency[FLOW] = ni_regs_lat.latency;
        assign ni_regs_viol_inc[FLOW] = node_viol_inc[q];
      end

      bfy_noc_ni_mem #(
          .CH_P(UNIT),
          .NX_P(NX_P),
          .NY_P(NY_P)
      ) u_ni_mem (
          .clk             (clk),
          .rst_n           (core_rst_n),
          .ni_mem_awid     (mem_awid[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awaddr   (mem_awaddr[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awlen    (mem_awlen[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awsize   (mem_awsize[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awburst  (mem_awburst[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awlock   (mem_awlock[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awcache  (mem_awcache[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awprot   (mem_awprot[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awqos    (mem_awqos[MST_BASE+:NUM_REQ_P]),
          .ni_mem_awvalid  (mem_awvalid[MST_BASE+:NUM_REQ_P]),
          .mem_ni_awready  (mem_awready[MST_BASE+:NUM_REQ_P]),
          .ni_mem_wdata    (mem_wdata[MST_BASE+:NUM_REQ_P]),
          .ni_mem_wstrb    (mem_wstrb[MST_BASE+:NUM_REQ_P]),
          .ni_mem_wlast    (mem_wlast[MST_BASE+:NUM_REQ_P]),
          .ni_mem_wvalid   (mem_wvalid[MST_BASE+:NUM_REQ_P]),
          .mem_ni_wready   (mem_wready[MST_BASE+:NUM_REQ_P]),
          .mem_ni_bid      (mem_bid[MST_BASE+:NUM_REQ_P]),
          .mem_ni_bresp    (mem_bresp[MST_BASE+:NUM_REQ_P]),
          .mem_ni_bvalid   (mem_bvalid[MST_BASE+:NUM_REQ_P]),
          .ni_mem_bready   (mem_bready[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arid     (mem_arid[MST_BASE+:NUM_REQ_P]),
          .ni_mem_araddr   (mem_araddr[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arlen    (mem_arlen[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arsize   (mem_arsize[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arburst  (mem_arburst[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arlock   (mem_arlock[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arcache  (mem_arcache[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arprot   (mem_arprot[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arqos    (mem_arqos[MST_BASE+:NUM_REQ_P]),
          .ni_mem_arvalid  (mem_arvalid[MST_BASE+:NUM_REQ_P]),
          .mem_ni_arready  (mem_arready[MST_BASE+:NUM_REQ_P]),
          .mem_ni_rid      (mem_rid[MST_BASE+:NUM_REQ_P]),
          .mem_ni_rdata    (mem_rdata[MST_BASE+:NUM_REQ_P]),
          .mem_ni_rresp    (mem_rresp[MST_BASE+:NUM_REQ_P]),
          .mem_ni_rlast    (mem_rlast[MST_BASE+:NUM_REQ_P]),
          .mem_ni_rvalid   (mem_rvalid[MST_BASE+:NUM_REQ_P]),
          .ni_mem_rready   (mem_rready[MST_BASE+:NUM_REQ_P]),
          .regs_ni_table   (regs_noc_table[n]),
          .regs_ni_period  (regs_noc_period),
          .regs_ni_start   (regs_ni_start),
          .regs_ni_mon_en  (regs_noc_mon_en),
          .regs_ni_bound   (regs_ni_bound),
          .router_ni_flit  (router_link_flit[n][PORT_LOCAL]),
          .ni_router_flit  (link_router_flit[n][PORT_LOCAL]),
          .ni_regs_lat     (ni_regs_lat),
          .ni_regs_viol_inc(node_viol_inc),
          .ni_regs_slot    (inj_slot),
          .ni_regs_idle    (ni_regs_idle[n])
      );
    end else begin : g_req
      bfy_noc_lat_t ni_regs_lat;
      logic [NX_P-1:0][1:0] node_viol_inc;

      // take the request flows of this requestor, one per channel
      for (genvar ch = 0; ch < NX_P; ch++) begin : g_flow
        localparam int unsigned FLOW = flow_index(conn_index(UNIT, ch, NX_P), 1'b0, NUM_CONN_P);
        localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(ch);

        assign ni_regs_lat_valid[FLOW] = ni_regs_lat.lat_valid && (ni_regs_lat.lat_peer == PEER);
        assign ni_regs_latency[FLOW]   = ni_regs_lat.latency;
        assign ni_regs_viol_inc[FLOW]  = node_viol_inc[ch];
      end

      bfy_noc_ni_req #(
          .REQ_P(UNIT),
          .NX_P (NX_P),
          .NY_P (NY_P)
      ) u_ni_req (
          .clk             (clk),
          .rst_n           (core_rst_n),
          .req_ni_awid     (req_awid[UNIT]),
          .req_ni_awaddr   (req_awaddr[UNIT]),
          .req_ni_awlen    (req_awlen[UNIT]),
          .req_ni_awsize   (req_awsize[UNIT]),
          .req_ni_awburst  (req_awburst[UNIT]),
          .req_ni_awlock   (req_awlock[UNIT]),
          .req_ni_awcache  (req_awcache[UNIT]),
          .req_ni_awprot   (req_awprot[UNIT]),
          .req_ni_awqos    (req_awqos[UNIT]),
          .req_ni_awvalid  (req_awvalid[UNIT]),
          .ni_req_awready  (req_awready[UNIT]),
          .req_ni_wdata    (req_wdata[UNIT]),
          .req_ni_wstrb    (req_wstrb[UNIT]),
          .req_ni_wlast    (req_wlast[UNIT]),
          .req_ni_wvalid   (req_wvalid[UNIT]),
          .ni_req_wready   (req_wready[UNIT]),
          .ni_req_bid      (req_bid[UNIT]),
          .ni_req_bresp    (req_bresp[UNIT]),
          .ni_req_bvalid   (req_bvalid[UNIT]),
          .req_ni_bready   (req_bready[UNIT]),
          .req_ni_arid     (req_arid[UNIT]),
          .req_ni_araddr   (req_araddr[UNIT]),
          .req_ni_arlen    (req_arlen[UNIT]),
          .req_ni_arsize   (req_arsize[UNIT]),
          .req_ni_arburst  (req_arburst[UNIT]),
          .req_ni_arlock   (req_arlock[UNIT]),
          .req_ni_arcache  (req_arcache[UNIT]),
          .req_ni_arprot   (req_arprot[UNIT]),
          .req_ni_arqos    (req_arqos[UNIT]),
          .req_ni_arvalid  (req_arvalid[UNIT]),
          .ni_req_arready  (req_arready[UNIT]),
          .ni_req_rid      (req_rid[UNIT]),
          .ni_req_rdata    (req_rdata[UNIT]),
          .ni_req_rresp    (req_rresp[UNIT]),
          .ni_req_rlast    (req_rlast[UNIT]),
          .ni_req_rvalid   (req_rvalid[UNIT]),
          .req_ni_rready   (req_rready[UNIT]),
          .regs_ni_table   (regs_noc_table[n]),
          .regs_ni_period  (regs_noc_period),
          .regs_ni_start   (regs_ni_start),
          .regs_ni_run     (regs_ni_run),
          .regs_ni_chan_pos(regs_noc_chan_pos),
          .regs_ni_mon_en  (regs_noc_mon_en),
          .regs_ni_bound   (regs_noc_bound[UNIT*NX_P+:NX_P]),
          .router_ni_flit  (router_link_flit[n][PORT_LOCAL]),
          .ni_router_flit  (link_router_flit[n][PORT_LOCAL]),
          .ni_regs_lat     (ni_regs_lat),
          .ni_regs_viol_inc(node_viol_inc),
          .ni_regs_slot    (inj_slot),
          .ni_regs_idle    (ni_regs_idle[n])
      );
    end
  end

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
