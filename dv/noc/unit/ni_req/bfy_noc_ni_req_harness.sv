// Requestor NI unit harness

module bfy_noc_ni_req_harness
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned REQ_P  = 5,
    localparam int unsigned CONN_P = NOC_NX
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave, named for the testbench's AXI master
    input  logic [   NOC_ID_W-1:0] s_axi_awid,
    input  logic [ NOC_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  NOC_LEN_W-1:0] s_axi_awlen,
    input  logic [ NOC_SIZE_W-1:0] s_axi_awsize,
    input  logic [NOC_BURST_W-1:0] s_axi_awburst,
    input  logic                   s_axi_awlock,
    input  logic [NOC_CACHE_W-1:0] s_axi_awcache,
    input  logic [ NOC_PROT_W-1:0] s_axi_awprot,
    input  logic [  NOC_QOS_W-1:0] s_axi_awqos,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [ NOC_DATA_W-1:0] s_axi_wdata,
    input  logic [ NOC_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [   NOC_ID_W-1:0] s_axi_bid,
    output logic [ NOC_RESP_W-1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [   NOC_ID_W-1:0] s_axi_arid,
    input  logic [ NOC_ADDR_W-1:0] s_axi_araddr,
    input  logic [  NOC_LEN_W-1:0] s_axi_arlen,
    input  logic [ NOC_SIZE_W-1:0] s_axi_arsize,
    input  logic [NOC_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arlock,
    input  logic [NOC_CACHE_W-1:0] s_axi_arcache,
    input  logic [ NOC_PROT_W-1:0] s_axi_arprot,
    input  logic [  NOC_QOS_W-1:0] s_axi_arqos,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    output logic [   NOC_ID_W-1:0] s_axi_rid,
    output logic [ NOC_DATA_W-1:0] s_axi_rdata,
    output logic [ NOC_RESP_W-1:0] s_axi_rresp,
    output logic                   s_axi_rlast,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,

    // configuration, flattened
    input logic [NOC_SLOTS*NOC_ENTRY_W-1:0] cfg_table,
    input logic [         NOC_PERIOD_W-1:0] cfg_period,
    input logic                             cfg_start,
    input logic                             cfg_run,
    input logic [       NOC_CHAN_POS_W-1:0] cfg_chan_pos,
    input logic                             cfg_mon_en,
    input logic [     CONN_P*NOC_LAT_W-1:0] cfg_bound,

    // router local port, flattened
    input  logic [NOC_FLIT_W-1:0] router_flit,
    output logic [NOC_FLIT_W-1:0] inject_flit,

    // monitor and status
    output logic [$bits(bfy_noc_lat_t)-1:0] ni_lat,
    output logic [            CONN_P*2-1:0] ni_viol_inc,
    output logic [          NOC_SLOT_W-1:0] ni_slot,
    output logic                            ni_idle
);

  bfy_noc_table_t regs_table;
  logic [CONN_P-1:0][NOC_LAT_W-1:0] regs_bound;
  bfy_noc_flit_t router_ni_flit;
  bfy_noc_flit_t ni_router_flit;
  bfy_noc_lat_t ni_regs_lat;
  logic [CONN_P-1:0][1:0] ni_regs_viol_inc;

  assign regs_table = cfg_table;
  assign regs_bound = cfg_bound;
  assign router_ni_flit = router_flit;
  assign inject_flit = ni_router_flit;
  assign ni_lat = ni_regs_lat;
  assign ni_viol_inc = ni_regs_viol_inc;

  bfy_noc_ni_req #(
      .REQ_P(REQ_P)
  ) u_ni (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_ni_awid     (s_axi_awid),
      .req_ni_awaddr   (s_axi_awaddr),
      .req_ni_awlen    (s_axi_awlen),
      .req_ni_awsize   (s_axi_awsize),
      .req_ni_awburst  (s_axi_awburst),
      .req_ni_awlock   (s_axi_awlock),
      .req_ni_awcache  (s_axi_awcache),
      .req_ni_awprot   (s_axi_awprot),
      .req_ni_awqos    (s_axi_awqos),
      .req_ni_awvalid  (s_axi_awvalid),
      .ni_req_awready  (s_axi_awready),
      .req_ni_wdata    (s_axi_wdata),
      .req_ni_wstrb    (s_axi_wstrb),
      .req_ni_wlast    (s_axi_wlast),
      .req_ni_wvalid   (s_axi_wvalid),
      .ni_req_wready   (s_axi_wready),
      .ni_req_bid      (s_axi_bid),
      .ni_req_bresp    (s_axi_bresp),
      .ni_req_bvalid   (s_axi_bvalid),
      .req_ni_bready   (s_axi_bready),
      .req_ni_arid     (s_axi_arid),
      .req_ni_araddr   (s_axi_araddr),
      .req_ni_arlen    (s_axi_arlen),
      .req_ni_arsize   (s_axi_arsize),
      .req_ni_arburst  (s_axi_arburst),
      .req_ni_arlock   (s_axi_arlock),
      .req_ni_arcache  (s_axi_arcache),
      .req_ni_arprot   (s_axi_arprot),
      .req_ni_arqos    (s_axi_arqos),
      .req_ni_arvalid  (s_axi_arvalid),
      .ni_req_arready  (s_axi_arready),
      .ni_req_rid      (s_axi_rid),
      .ni_req_rdata    (s_axi_rdata),
      .ni_req_rresp    (s_axi_rresp),
      .ni_req_rlast    (s_axi_rlast),
      .ni_req_rvalid   (s_axi_rvalid),
      .req_ni_rready   (s_axi_rready),
      .regs_ni_table   (regs_table),
      .regs_ni_period  (cfg_period),
      .regs_ni_start   (cfg_start),
      .regs_ni_run     (cfg_run),
      .regs_ni_chan_pos(cfg_chan_pos),
      .regs_ni_mon_en  (cfg_mon_en),
      .regs_ni_bound   (regs_bound),
      .router_ni_flit  (router_ni_flit),
      .ni_router_flit  (ni_router_flit),
      .ni_regs_lat     (ni_regs_lat),
      .ni_regs_viol_inc(ni_regs_viol_inc),
      .ni_regs_slot    (ni_slot),
      .ni_regs_idle    (ni_idle)
  );

endmodule
