// Memory NI unit testbench top

module bfy_noc_ni_mem_harness
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CH_P   = 0,
    localparam int unsigned CONN_P = NOC_NUM_REQ
) (
    input logic clk,
    input logic rst_n,

    output logic [CONN_P-1:0][NOC_ID_W-1:0] ni_mem_awid,
    output logic [CONN_P-1:0][NOC_CTRL_ADDR_W-1:0] ni_mem_awaddr,
    output logic [CONN_P-1:0][NOC_LEN_W-1:0] ni_mem_awlen,
    output logic [CONN_P-1:0][NOC_SIZE_W-1:0] ni_mem_awsize,
    output logic [CONN_P-1:0][NOC_BURST_W-1:0] ni_mem_awburst,
    output logic [CONN_P-1:0] ni_mem_awlock,
    output logic [CONN_P-1:0][NOC_CACHE_W-1:0] ni_mem_awcache,
    output logic [CONN_P-1:0][NOC_PROT_W-1:0] ni_mem_awprot,
    output logic [CONN_P-1:0][NOC_QOS_W-1:0] ni_mem_awqos,
    output logic [CONN_P-1:0] ni_mem_awvalid,
    output logic [CONN_P-1:0][NOC_DATA_W-1:0] ni_mem_wdata,
    output logic [CONN_P-1:0][NOC_STRB_W-1:0] ni_mem_wstrb,
    output logic [CONN_P-1:0] ni_mem_wlast,
    output logic [CONN_P-1:0] ni_mem_wvalid,
    output logic [CONN_P-1:0] ni_mem_bready,
    output logic [CONN_P-1:0][NOC_ID_W-1:0] ni_mem_arid,
    output logic [CONN_P-1:0][NOC_CTRL_ADDR_W-1:0] ni_mem_araddr,
    output logic [CONN_P-1:0][NOC_LEN_W-1:0] ni_mem_arlen,
    output logic [CONN_P-1:0][NOC_SIZE_W-1:0] ni_mem_arsize,
    output logic [CONN_P-1:0][NOC_BURST_W-1:0] ni_mem_arburst,
    output logic [CONN_P-1:0] ni_mem_arlock,
    output logic [CONN_P-1:0][NOC_CACHE_W-1:0] ni_mem_arcache,
    output logic [CONN_P-1:0][NOC_PROT_W-1:0] ni_mem_arprot,
    output logic [CONN_P-1:0][NOC_QOS_W-1:0] ni_mem_arqos,
    output logic [CONN_P-1:0] ni_mem_arvalid,
    output logic [CONN_P-1:0] ni_mem_rready,
    input logic [NOC_SLOTS*NOC_ENTRY_W-1:0] regs_ni_table,
    input logic [NOC_PERIOD_W-1:0] regs_ni_period,
    input logic regs_ni_start,
    input logic regs_ni_mon_en,
    input logic [CONN_P*NOC_LAT_W-1:0] regs_ni_bound,
    input logic [NOC_FLIT_W-1:0] router_ni_flit,
    output logic [NOC_FLIT_W-1:0] ni_router_flit,
    output logic [$bits(bfy_noc_lat_t)-1:0] ni_regs_lat,
    output logic [CONN_P*2-1:0] ni_regs_viol_inc,
    output logic [NOC_SLOT_W-1:0] ni_regs_slot,
    output logic ni_regs_idle
);

  // AXI inputs of the masters, driven through g_mst[k]
  logic [CONN_P-1:0] mem_ni_awready;
  logic [CONN_P-1:0] mem_ni_wready;
  logic [CONN_P-1:0][NOC_ID_W-1:0] mem_ni_bid;
  logic [CONN_P-1:0][NOC_RESP_W-1:0] mem_ni_bresp;
  logic [CONN_P-1:0] mem_ni_bvalid;
  logic [CONN_P-1:0] mem_ni_arready;
  logic [CONN_P-1:0][NOC_ID_W-1:0] mem_ni_rid;
  logic [CONN_P-1:0][NOC_DATA_W-1:0] mem_ni_rdata;
  logic [CONN_P-1:0][NOC_RESP_W-1:0] mem_ni_rresp;
  logic [CONN_P-1:0] mem_ni_rlast;
  logic [CONN_P-1:0] mem_ni_rvalid;

  // Each master's signals are repeated under g_mst[k].axi_* for the AXI
  // models. The model drives the inputs there and the top ports read them.

  for (genvar mst = 0; mst < CONN_P; mst++) begin : g_mst
    logic [NOC_ID_W-1:0] axi_awid;
    logic [NOC_CTRL_ADDR_W-1:0] axi_awaddr;
    logic [NOC_LEN_W-1:0] axi_awlen;
    logic [NOC_SIZE_W-1:0] axi_awsize;
    logic [NOC_BURST_W-1:0] axi_awburst;
    logic axi_awlock;
    logic [NOC_CACHE_W-1:0] axi_awcache;
    logic [NOC_PROT_W-1:0] axi_awprot;
    logic [NOC_QOS_W-1:0] axi_awqos;
    logic axi_awvalid;
    logic axi_awready;
    logic [NOC_DATA_W-1:0] axi_wdata;
    logic [NOC_STRB_W-1:0] axi_wstrb;
    logic axi_wlast;
    logic axi_wvalid;
    logic axi_wready;
    logic [NOC_ID_W-1:0] axi_bid;
    logic [NOC_RESP_W-1:0] axi_bresp;
    logic axi_bvalid;
    logic axi_bready;
    logic [NOC_ID_W-1:0] axi_arid;
    logic [NOC_CTRL_ADDR_W-1:0] axi_araddr;
    logic [NOC_LEN_W-1:0] axi_arlen;
    logic [NOC_SIZE_W-1:0] axi_arsize;
    logic [NOC_BURST_W-1:0] axi_arburst;
    logic axi_arlock;
    logic [NOC_CACHE_W-1:0] axi_arcache;
    logic [NOC_PROT_W-1:0] axi_arprot;
    logic [NOC_QOS_W-1:0] axi_arqos;
    logic axi_arvalid;
    logic axi_arready;
    logic [NOC_ID_W-1:0] axi_rid;
    logic [NOC_DATA_W-1:0] axi_rdata;
    logic [NOC_RESP_W-1:0] axi_rresp;
    logic axi_rlast;
    logic axi_rvalid;
    logic axi_rready;

    assign axi_awid = ni_mem_awid[mst];
    assign axi_awaddr = ni_mem_awaddr[mst];
    assign axi_awlen = ni_mem_awlen[mst];
    assign axi_awsize = ni_mem_awsize[mst];
    assign axi_awburst = ni_mem_awburst[mst];
    assign axi_awlock = ni_mem_awlock[mst];
    assign axi_awcache = ni_mem_awcache[mst];
    assign axi_awprot = ni_mem_awprot[mst];
    assign axi_awqos = ni_mem_awqos[mst];
    assign axi_awvalid = ni_mem_awvalid[mst];
    assign mem_ni_awready[mst] = axi_awready;
    assign axi_wdata = ni_mem_wdata[mst];
    assign axi_wstrb = ni_mem_wstrb[mst];
    assign axi_wlast = ni_mem_wlast[mst];
    assign axi_wvalid = ni_mem_wvalid[mst];
    assign mem_ni_wready[mst] = axi_wready;
    assign mem_ni_bid[mst] = axi_bid;
    assign mem_ni_bresp[mst] = axi_bresp;
    assign mem_ni_bvalid[mst] = axi_bvalid;
    assign axi_bready = ni_mem_bready[mst];
    assign axi_arid = ni_mem_arid[mst];
    assign axi_araddr = ni_mem_araddr[mst];
    assign axi_arlen = ni_mem_arlen[mst];
    assign axi_arsize = ni_mem_arsize[mst];
    assign axi_arburst = ni_mem_arburst[mst];
    assign axi_arlock = ni_mem_arlock[mst];
    assign axi_arcache = ni_mem_arcache[mst];
    assign axi_arprot = ni_mem_arprot[mst];
    assign axi_arqos = ni_mem_arqos[mst];
    assign axi_arvalid = ni_mem_arvalid[mst];
    assign mem_ni_arready[mst] = axi_arready;
    assign mem_ni_rid[mst] = axi_rid;
    assign mem_ni_rdata[mst] = axi_rdata;
    assign mem_ni_rresp[mst] = axi_rresp;
    assign mem_ni_rlast[mst] = axi_rlast;
    assign mem_ni_rvalid[mst] = axi_rvalid;
    assign axi_rready = ni_mem_rready[mst];

  end

  bfy_noc_ni_mem #(
      .CH_P(CH_P),
      .NX_P(NOC_NX),
      .NY_P(NOC_NY)
  ) u_ni_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .ni_mem_awid     (ni_mem_awid),
      .ni_mem_awaddr   (ni_mem_awaddr),
      .ni_mem_awlen    (ni_mem_awlen),
      .ni_mem_awsize   (ni_mem_awsize),
      .ni_mem_awburst  (ni_mem_awburst),
      .ni_mem_awlock   (ni_mem_awlock),
      .ni_mem_awcache  (ni_mem_awcache),
      .ni_mem_awprot   (ni_mem_awprot),
      .ni_mem_awqos    (ni_mem_awqos),
      .ni_mem_awvalid  (ni_mem_awvalid),
      .mem_ni_awready  (mem_ni_awready),
      .ni_mem_wdata    (ni_mem_wdata),
      .ni_mem_wstrb    (ni_mem_wstrb),
      .ni_mem_wlast    (ni_mem_wlast),
      .ni_mem_wvalid   (ni_mem_wvalid),
      .mem_ni_wready   (mem_ni_wready),
      .mem_ni_bid      (mem_ni_bid),
      .mem_ni_bresp    (mem_ni_bresp),
      .mem_ni_bvalid   (mem_ni_bvalid),
      .ni_mem_bready   (ni_mem_bready),
      .ni_mem_arid     (ni_mem_arid),
      .ni_mem_araddr   (ni_mem_araddr),
      .ni_mem_arlen    (ni_mem_arlen),
      .ni_mem_arsize   (ni_mem_arsize),
      .ni_mem_arburst  (ni_mem_arburst),
      .ni_mem_arlock   (ni_mem_arlock),
      .ni_mem_arcache  (ni_mem_arcache),
      .ni_mem_arprot   (ni_mem_arprot),
      .ni_mem_arqos    (ni_mem_arqos),
      .ni_mem_arvalid  (ni_mem_arvalid),
      .mem_ni_arready  (mem_ni_arready),
      .mem_ni_rid      (mem_ni_rid),
      .mem_ni_rdata    (mem_ni_rdata),
      .mem_ni_rresp    (mem_ni_rresp),
      .mem_ni_rlast    (mem_ni_rlast),
      .mem_ni_rvalid   (mem_ni_rvalid),
      .ni_mem_rready   (ni_mem_rready),
      .regs_ni_table   (regs_ni_table),
      .regs_ni_period  (regs_ni_period),
      .regs_ni_start   (regs_ni_start),
      .regs_ni_mon_en  (regs_ni_mon_en),
      .regs_ni_bound   (regs_ni_bound),
      .router_ni_flit  (router_ni_flit),
      .ni_router_flit  (ni_router_flit),
      .ni_regs_lat     (ni_regs_lat),
      .ni_regs_viol_inc(ni_regs_viol_inc),
      .ni_regs_slot    (ni_regs_slot),
      .ni_regs_idle    (ni_regs_idle)
  );

endmodule
