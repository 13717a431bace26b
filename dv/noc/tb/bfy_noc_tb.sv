// NoC top-level testbench wrapper

module bfy_noc_tb
  import bfy_pkg::APB_ADDR_W;
  import bfy_pkg::APB_DATA_W;
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P      = NOC_NX,
    parameter  int unsigned NY_P      = NOC_NY,
    localparam int unsigned NUM_REQ_P = NX_P * (NY_P - 1),
    localparam int unsigned NUM_MST_P = NUM_REQ_P * NX_P
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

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

    output logic irq
);

  // Hold assertions off until the testbench has run the clock with the reset
  // asserted. From a random initial state a reset that starts low has no
  // falling edge, so the reset flops take it only at the first clock.
  logic assertions_on = 1'b0;

  initial $assertoff;

  always @(posedge assertions_on) $asserton;

  // port arrays of the top
  logic [NUM_REQ_P-1:0][NOC_ID_W-1:0] req_awid;
  logic [NUM_REQ_P-1:0][NOC_ADDR_W-1:0] req_awaddr;
  logic [NUM_REQ_P-1:0][NOC_LEN_W-1:0] req_awlen;
  logic [NUM_REQ_P-1:0][NOC_SIZE_W-1:0] req_awsize;
  logic [NUM_REQ_P-1:0][NOC_BURST_W-1:0] req_awburst;
  logic [NUM_REQ_P-1:0] req_awlock;
  logic [NUM_REQ_P-1:0][NOC_CACHE_W-1:0] req_awcache;
  logic [NUM_REQ_P-1:0][NOC_PROT_W-1:0] req_awprot;
  logic [NUM_REQ_P-1:0][NOC_QOS_W-1:0] req_awqos;
  logic [NUM_REQ_P-1:0] req_awvalid;
  logic [NUM_REQ_P-1:0] req_awready;
  logic [NUM_REQ_P-1:0][NOC_DATA_W-1:0] req_wdata;
  logic [NUM_REQ_P-1:0][NOC_STRB_W-1:0] req_wstrb;
  logic [NUM_REQ_P-1:0] req_wlast;
  logic [NUM_REQ_P-1:0] req_wvalid;
  logic [NUM_REQ_P-1:0] req_wready;
  logic [NUM_REQ_P-1:0][NOC_ID_W-1:0] req_bid;
  logic [NUM_REQ_P-1:0][NOC_RESP_W-1:0] req_bresp;
  logic [NUM_REQ_P-1:0] req_bvalid;
  logic [NUM_REQ_P-1:0] req_bready;
  logic [NUM_REQ_P-1:0][NOC_ID_W-1:0] req_arid;
  logic [NUM_REQ_P-1:0][NOC_ADDR_W-1:0] req_araddr;
  logic [NUM_REQ_P-1:0][NOC_LEN_W-1:0] req_arlen;
  logic [NUM_REQ_P-1:0][NOC_SIZE_W-1:0] req_arsize;
  logic [NUM_REQ_P-1:0][NOC_BURST_W-1:0] req_arburst;
  logic [NUM_REQ_P-1:0] req_arlock;
  logic [NUM_REQ_P-1:0][NOC_CACHE_W-1:0] req_arcache;
  logic [NUM_REQ_P-1:0][NOC_PROT_W-1:0] req_arprot;
  logic [NUM_REQ_P-1:0][NOC_QOS_W-1:0] req_arqos;
  logic [NUM_REQ_P-1:0] req_arvalid;
  logic [NUM_REQ_P-1:0] req_arready;
  logic [NUM_REQ_P-1:0][NOC_ID_W-1:0] req_rid;
  logic [NUM_REQ_P-1:0][NOC_DATA_W-1:0] req_rdata;
  logic [NUM_REQ_P-1:0][NOC_RESP_W-1:0] req_rresp;
  logic [NUM_REQ_P-1:0] req_rlast;
  logic [NUM_REQ_P-1:0] req_rvalid;
  logic [NUM_REQ_P-1:0] req_rready;
  logic [NUM_MST_P-1:0][NOC_ID_W-1:0] mem_awid;
  logic [NUM_MST_P-1:0][NOC_CTRL_ADDR_W-1:0] mem_awaddr;
  logic [NUM_MST_P-1:0][NOC_LEN_W-1:0] mem_awlen;
  logic [NUM_MST_P-1:0][NOC_SIZE_W-1:0] mem_awsize;
  logic [NUM_MST_P-1:0][NOC_BURST_W-1:0] mem_awburst;
  logic [NUM_MST_P-1:0] mem_awlock;
  logic [NUM_MST_P-1:0][NOC_CACHE_W-1:0] mem_awcache;
  logic [NUM_MST_P-1:0][NOC_PROT_W-1:0] mem_awprot;
  logic [NUM_MST_P-1:0][NOC_QOS_W-1:0] mem_awqos;
  logic [NUM_MST_P-1:0] mem_awvalid;
  logic [NUM_MST_P-1:0] mem_awready;
  logic [NUM_MST_P-1:0][NOC_DATA_W-1:0] mem_wdata;
  logic [NUM_MST_P-1:0][NOC_STRB_W-1:0] mem_wstrb;
  logic [NUM_MST_P-1:0] mem_wlast;
  logic [NUM_MST_P-1:0] mem_wvalid;
  logic [NUM_MST_P-1:0] mem_wready;
  logic [NUM_MST_P-1:0][NOC_ID_W-1:0] mem_bid;
  logic [NUM_MST_P-1:0][NOC_RESP_W-1:0] mem_bresp;
  logic [NUM_MST_P-1:0] mem_bvalid;
  logic [NUM_MST_P-1:0] mem_bready;
  logic [NUM_MST_P-1:0][NOC_ID_W-1:0] mem_arid;
  logic [NUM_MST_P-1:0][NOC_CTRL_ADDR_W-1:0] mem_araddr;
  logic [NUM_MST_P-1:0][NOC_LEN_W-1:0] mem_arlen;
  logic [NUM_MST_P-1:0][NOC_SIZE_W-1:0] mem_arsize;
  logic [NUM_MST_P-1:0][NOC_BURST_W-1:0] mem_arburst;
  logic [NUM_MST_P-1:0] mem_arlock;
  logic [NUM_MST_P-1:0][NOC_CACHE_W-1:0] mem_arcache;
  logic [NUM_MST_P-1:0][NOC_PROT_W-1:0] mem_arprot;
  logic [NUM_MST_P-1:0][NOC_QOS_W-1:0] mem_arqos;
  logic [NUM_MST_P-1:0] mem_arvalid;
  logic [NUM_MST_P-1:0] mem_arready;
  logic [NUM_MST_P-1:0][NOC_ID_W-1:0] mem_rid;
  logic [NUM_MST_P-1:0][NOC_DATA_W-1:0] mem_rdata;
  logic [NUM_MST_P-1:0][NOC_RESP_W-1:0] mem_rresp;
  logic [NUM_MST_P-1:0] mem_rlast;
  logic [NUM_MST_P-1:0] mem_rvalid;
  logic [NUM_MST_P-1:0] mem_rready;

  bfy_noc_top #(
      .NX_P(NX_P),
      .NY_P(NY_P)
  ) u_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .pclk       (pclk),
      .presetn    (presetn),
      .req_awid   (req_awid),
      .req_awaddr (req_awaddr),
      .req_awlen  (req_awlen),
      .req_awsize (req_awsize),
      .req_awburst(req_awburst),
      .req_awlock (req_awlock),
      .req_awcache(req_awcache),
      .req_awprot (req_awprot),
      .req_awqos  (req_awqos),
      .req_awvalid(req_awvalid),
      .req_awready(req_awready),
      .req_wdata  (req_wdata),
      .req_wstrb  (req_wstrb),
      .req_wlast  (req_wlast),
      .req_wvalid (req_wvalid),
      .req_wready (req_wready),
      .req_bid    (req_bid),
      .req_bresp  (req_bresp),
      .req_bvalid (req_bvalid),
      .req_bready (req_bready),
      .req_arid   (req_arid),
      .req_araddr (req_araddr),
      .req_arlen  (req_arlen),
      .req_arsize (req_arsize),
      .req_arburst(req_arburst),
      .req_arlock (req_arlock),
      .req_arcache(req_arcache),
      .req_arprot (req_arprot),
      .req_arqos  (req_arqos),
      .req_arvalid(req_arvalid),
      .req_arready(req_arready),
      .req_rid    (req_rid),
      .req_rdata  (req_rdata),
      .req_rresp  (req_rresp),
      .req_rlast  (req_rlast),
      .req_rvalid (req_rvalid),
      .req_rready (req_rready),
      .mem_awid   (mem_awid),
      .mem_awaddr (mem_awaddr),
      .mem_awlen  (mem_awlen),
      .mem_awsize (mem_awsize),
      .mem_awburst(mem_awburst),
      .mem_awlock (mem_awlock),
      .mem_awcache(mem_awcache),
      .mem_awprot (mem_awprot),
      .mem_awqos  (mem_awqos),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_wdata  (mem_wdata),
      .mem_wstrb  (mem_wstrb),
      .mem_wlast  (mem_wlast),
      .mem_wvalid (mem_wvalid),
      .mem_wready (mem_wready),
      .mem_bid    (mem_bid),
      .mem_bresp  (mem_bresp),
      .mem_bvalid (mem_bvalid),
      .mem_bready (mem_bready),
      .mem_arid   (mem_arid),
      .mem_araddr (mem_araddr),
      .mem_arlen  (mem_arlen),
      .mem_arsize (mem_arsize),
      .mem_arburst(mem_arburst),
      .mem_arlock (mem_arlock),
      .mem_arcache(mem_arcache),
      .mem_arprot (mem_arprot),
      .mem_arqos  (mem_arqos),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_rid    (mem_rid),
      .mem_rdata  (mem_rdata),
      .mem_rresp  (mem_rresp),
      .mem_rlast  (mem_rlast),
      .mem_rvalid (mem_rvalid),
      .mem_rready (mem_rready),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq)
  );

  // Every requestor port and master port appears as a generate scope with
  // flat AXI names (g_req[q].axi_*, g_mem[k].axi_*), so that an AXI model
  // can attach to any of them by the prefix "axi". The testbench drives the
  // inputs of every scope, the unused ones included.

  // requestor ports, AXI4 slaves
  for (genvar q = 0; q < NUM_REQ_P; q++) begin : g_req
    logic [NOC_ID_W-1:0] axi_awid;
    logic [NOC_ADDR_W-1:0] axi_awaddr;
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
    logic [NOC_ADDR_W-1:0] axi_araddr;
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

    assign req_awid[q] = axi_awid;
    assign req_awaddr[q] = axi_awaddr;
    assign req_awlen[q] = axi_awlen;
    assign req_awsize[q] = axi_awsize;
    assign req_awburst[q] = axi_awburst;
    assign req_awlock[q] = axi_awlock;
    assign req_awcache[q] = axi_awcache;
    assign req_awprot[q] = axi_awprot;
    assign req_awqos[q] = axi_awqos;
    assign req_awvalid[q] = axi_awvalid;
    assign axi_awready = req_awready[q];
    assign req_wdata[q] = axi_wdata;
    assign req_wstrb[q] = axi_wstrb;
    assign req_wlast[q] = axi_wlast;
    assign req_wvalid[q] = axi_wvalid;
    assign axi_wready = req_wready[q];
    assign axi_bid = req_bid[q];
    assign axi_bresp = req_bresp[q];
    assign axi_bvalid = req_bvalid[q];
    assign req_bready[q] = axi_bready;
    assign req_arid[q] = axi_arid;
    assign req_araddr[q] = axi_araddr;
    assign req_arlen[q] = axi_arlen;
    assign req_arsize[q] = axi_arsize;
    assign req_arburst[q] = axi_arburst;
    assign req_arlock[q] = axi_arlock;
    assign req_arcache[q] = axi_arcache;
    assign req_arprot[q] = axi_arprot;
    assign req_arqos[q] = axi_arqos;
    assign req_arvalid[q] = axi_arvalid;
    assign axi_arready = req_arready[q];
    assign axi_rid = req_rid[q];
    assign axi_rdata = req_rdata[q];
    assign axi_rresp = req_rresp[q];
    assign axi_rlast = req_rlast[q];
    assign axi_rvalid = req_rvalid[q];
    assign req_rready[q] = axi_rready;
  end

  // controller ports, AXI4 masters, k = channel * requestors + requestor
  for (genvar k = 0; k < NUM_MST_P; k++) begin : g_mem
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

    assign axi_awid = mem_awid[k];
    assign axi_awaddr = mem_awaddr[k];
    assign axi_awlen = mem_awlen[k];
    assign axi_awsize = mem_awsize[k];
    assign axi_awburst = mem_awburst[k];
    assign axi_awlock = mem_awlock[k];
    assign axi_awcache = mem_awcache[k];
    assign axi_awprot = mem_awprot[k];
    assign axi_awqos = mem_awqos[k];
    assign axi_awvalid = mem_awvalid[k];
    assign mem_awready[k] = axi_awready;
    assign axi_wdata = mem_wdata[k];
    assign axi_wstrb = mem_wstrb[k];
    assign axi_wlast = mem_wlast[k];
    assign axi_wvalid = mem_wvalid[k];
    assign mem_wready[k] = axi_wready;
    assign mem_bid[k] = axi_bid;
    assign mem_bresp[k] = axi_bresp;
    assign mem_bvalid[k] = axi_bvalid;
    assign axi_bready = mem_bready[k];
    assign axi_arid = mem_arid[k];
    assign axi_araddr = mem_araddr[k];
    assign axi_arlen = mem_arlen[k];
    assign axi_arsize = mem_arsize[k];
    assign axi_arburst = mem_arburst[k];
    assign axi_arlock = mem_arlock[k];
    assign axi_arcache = mem_arcache[k];
    assign axi_arprot = mem_arprot[k];
    assign axi_arqos = mem_arqos[k];
    assign axi_arvalid = mem_arvalid[k];
    assign mem_arready[k] = axi_arready;
    assign mem_rid[k] = axi_rid;
    assign mem_rdata[k] = axi_rdata;
    assign mem_rresp[k] = axi_rresp;
    assign mem_rlast[k] = axi_rlast;
    assign mem_rvalid[k] = axi_rvalid;
    assign axi_rready = mem_rready[k];
  end

endmodule
