// NoC system testbench wrapper

module bfy_noc_system_tb
  import bfy_pkg::APB_ADDR_W;
  import bfy_pkg::APB_DATA_W;
  import bfy_pkg::NUM_PHASE;
  import bfy_pkg::DFI_ADDR_W;
  import bfy_pkg::DFI_DATA_W;
  import bfy_pkg::DFI_MASK_W;
  import bfy_pkg::BA_W;
  import bfy_pkg::BG_W;
  import bfy_noc_pkg::*;
#(
    localparam int unsigned NUM_REQ_P = NOC_NX * (NOC_NY - 1),
    localparam int unsigned NUM_MST_P = NUM_REQ_P * NOC_NX
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // NoC APB4 register port
    input  logic                    noc_apb_psel,
    input  logic                    noc_apb_penable,
    input  logic                    noc_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] noc_apb_paddr,
    input  logic [  APB_DATA_W-1:0] noc_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] noc_apb_pstrb,
    input  logic [             2:0] noc_apb_pprot,
    output logic [  APB_DATA_W-1:0] noc_apb_prdata,
    output logic                    noc_apb_pready,
    output logic                    noc_apb_pslverr,
    output logic                    noc_irq,

    // controller APB4 register port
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
    output logic                    irq,

    // controller DFI 1:4 to the PHY model
    output logic [NUM_PHASE-1:0][DFI_ADDR_W-1:0] dfi_address,
    output logic [NUM_PHASE-1:0][      BA_W-1:0] dfi_bank,
    output logic [NUM_PHASE-1:0][      BG_W-1:0] dfi_bg,
    output logic [NUM_PHASE-1:0]                 dfi_act_n,
    output logic [NUM_PHASE-1:0]                 dfi_cs_n,
    output logic [NUM_PHASE-1:0]                 dfi_cke,
    output logic [NUM_PHASE-1:0]                 dfi_odt,
    output logic [NUM_PHASE-1:0]                 dfi_reset_n,
    output logic [NUM_PHASE-1:0]                 dfi_wrdata_en,
    output logic [NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    output logic [NUM_PHASE-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,
    output logic [NUM_PHASE-1:0]                 dfi_rddata_en,
    input  logic [NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_rddata,
    input  logic [NUM_PHASE-1:0]                 dfi_rddata_valid,
    output logic                                 dfi_init_start,
    input  logic                                 dfi_init_complete,
    output logic                                 dfi_train_start,
    input  logic                                 dfi_train_done
);

  // Keep the checkers off until the testbench has clocked both blocks in
  // reset. Flops that start at random values only take a reset that is
  // already low at their first clock edge.
  logic assertions_on = 1'b0;

  initial $assertoff;

  always @(posedge assertions_on) $asserton;

  // port arrays of the NoC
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

  bfy_noc_top u_noc (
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
      .apb_psel   (noc_apb_psel),
      .apb_penable(noc_apb_penable),
      .apb_pwrite (noc_apb_pwrite),
      .apb_paddr  (noc_apb_paddr),
      .apb_pwdata (noc_apb_pwdata),
      .apb_pstrb  (noc_apb_pstrb),
      .apb_pprot  (noc_apb_pprot),
      .apb_prdata (noc_apb_prdata),
      .apb_pready (noc_apb_pready),
      .apb_pslverr(noc_apb_pslverr),
      .irq        (noc_irq)
  );

  // Channel 0 controller on master ports 0 to 7. It shares the core clock
  // and reset of the NoC, as a controller behind a memory node must.
  bfy_dmc_top #(
      .AXI_ID_W(NOC_ID_W)
  ) u_dmc (
      .clk              (clk),
      .rst_n            (rst_n),
      .pclk             (pclk),
      .presetn          (presetn),
      // requestor 0
      .axi0_awid(mem_awid[0]),
      .axi0_awaddr(mem_awaddr[0]),
      .axi0_awlen(mem_awlen[0]),
      .axi0_awsize(mem_awsize[0]),
      .axi0_awburst(mem_awburst[0]),
      .axi0_awlock(mem_awlock[0]),
      .axi0_awcache(mem_awcache[0]),
      .axi0_awprot(mem_awprot[0]),
      .axi0_awqos(mem_awqos[0]),
      .axi0_awvalid(mem_awvalid[0]),
      .axi0_awready(mem_awready[0]),
      .axi0_wdata(mem_wdata[0]),
      .axi0_wstrb(mem_wstrb[0]),
      .axi0_wlast(mem_wlast[0]),
      .axi0_wvalid(mem_wvalid[0]),
      .axi0_wready(mem_wready[0]),
      .axi0_bid(mem_bid[0]),
      .axi0_bresp(mem_bresp[0]),
      .axi0_bvalid(mem_bvalid[0]),
      .axi0_bready(mem_bready[0]),
      .axi0_arid(mem_arid[0]),
      .axi0_araddr(mem_araddr[0]),
      .axi0_arlen(mem_arlen[0]),
      .axi0_arsize(mem_arsize[0]),
      .axi0_arburst(mem_arburst[0]),
      .axi0_arlock(mem_arlock[0]),
      .axi0_arcache(mem_arcache[0]),
      .axi0_arprot(mem_arprot[0]),
      .axi0_arqos(mem_arqos[0]),
      .axi0_arvalid(mem_arvalid[0]),
      .axi0_arready(mem_arready[0]),
      .axi0_rid(mem_rid[0]),
      .axi0_rdata(mem_rdata[0]),
      .axi0_rresp(mem_rresp[0]),
      .axi0_rlast(mem_rlast[0]),
      .axi0_rvalid(mem_rvalid[0]),
      .axi0_rready(mem_rready[0]),

      // requestor 1
      .axi1_awid(mem_awid[1]),
      .axi1_awaddr(mem_awaddr[1]),
      .axi1_awlen(mem_awlen[1]),
      .axi1_awsize(mem_awsize[1]),
      .axi1_awburst(mem_awburst[1]),
      .axi1_awlock(mem_awlock[1]),
      .axi1_awcache(mem_awcache[1]),
      .axi1_awprot(mem_awprot[1]),
      .axi1_awqos(mem_awqos[1]),
      .axi1_awvalid(mem_awvalid[1]),
      .axi1_awready(mem_awready[1]),
      .axi1_wdata(mem_wdata[1]),
      .axi1_wstrb(mem_wstrb[1]),
      .axi1_wlast(mem_wlast[1]),
      .axi1_wvalid(mem_wvalid[1]),
      .axi1_wready(mem_wready[1]),
      .axi1_bid(mem_bid[1]),
      .axi1_bresp(mem_bresp[1]),
      .axi1_bvalid(mem_bvalid[1]),
      .axi1_bready(mem_bready[1]),
      .axi1_arid(mem_arid[1]),
      .axi1_araddr(mem_araddr[1]),
      .axi1_arlen(mem_arlen[1]),
      .axi1_arsize(mem_arsize[1]),
      .axi1_arburst(mem_arburst[1]),
      .axi1_arlock(mem_arlock[1]),
      .axi1_arcache(mem_arcache[1]),
      .axi1_arprot(mem_arprot[1]),
      .axi1_arqos(mem_arqos[1]),
      .axi1_arvalid(mem_arvalid[1]),
      .axi1_arready(mem_arready[1]),
      .axi1_rid(mem_rid[1]),
      .axi1_rdata(mem_rdata[1]),
      .axi1_rresp(mem_rresp[1]),
      .axi1_rlast(mem_rlast[1]),
      .axi1_rvalid(mem_rvalid[1]),
      .axi1_rready(mem_rready[1]),

      // requestor 2
      .axi2_awid(mem_awid[2]),
      .axi2_awaddr(mem_awaddr[2]),
      .axi2_awlen(mem_awlen[2]),
      .axi2_awsize(mem_awsize[2]),
      .axi2_awburst(mem_awburst[2]),
      .axi2_awlock(mem_awlock[2]),
      .axi2_awcache(mem_awcache[2]),
      .axi2_awprot(mem_awprot[2]),
      .axi2_awqos(mem_awqos[2]),
      .axi2_awvalid(mem_awvalid[2]),
      .axi2_awready(mem_awready[2]),
      .axi2_wdata(mem_wdata[2]),
      .axi2_wstrb(mem_wstrb[2]),
      .axi2_wlast(mem_wlast[2]),
      .axi2_wvalid(mem_wvalid[2]),
      .axi2_wready(mem_wready[2]),
      .axi2_bid(mem_bid[2]),
      .axi2_bresp(mem_bresp[2]),
      .axi2_bvalid(mem_bvalid[2]),
      .axi2_bready(mem_bready[2]),
      .axi2_arid(mem_arid[2]),
      .axi2_araddr(mem_araddr[2]),
      .axi2_arlen(mem_arlen[2]),
      .axi2_arsize(mem_arsize[2]),
      .axi2_arburst(mem_arburst[2]),
      .axi2_arlock(mem_arlock[2]),
      .axi2_arcache(mem_arcache[2]),
      .axi2_arprot(mem_arprot[2]),
      .axi2_arqos(mem_arqos[2]),
      .axi2_arvalid(mem_arvalid[2]),
      .axi2_arready(mem_arready[2]),
      .axi2_rid(mem_rid[2]),
      .axi2_rdata(mem_rdata[2]),
      .axi2_rresp(mem_rresp[2]),
      .axi2_rlast(mem_rlast[2]),
      .axi2_rvalid(mem_rvalid[2]),
      .axi2_rready(mem_rready[2]),

      // requestor 3
      .axi3_awid(mem_awid[3]),
      .axi3_awaddr(mem_awaddr[3]),
      .axi3_awlen(mem_awlen[3]),
      .axi3_awsize(mem_awsize[3]),
      .axi3_awburst(mem_awburst[3]),
      .axi3_awlock(mem_awlock[3]),
      .axi3_awcache(mem_awcache[3]),
      .axi3_awprot(mem_awprot[3]),
      .axi3_awqos(mem_awqos[3]),
      .axi3_awvalid(mem_awvalid[3]),
      .axi3_awready(mem_awready[3]),
      .axi3_wdata(mem_wdata[3]),
      .axi3_wstrb(mem_wstrb[3]),
      .axi3_wlast(mem_wlast[3]),
      .axi3_wvalid(mem_wvalid[3]),
      .axi3_wready(mem_wready[3]),
      .axi3_bid(mem_bid[3]),
      .axi3_bresp(mem_bresp[3]),
      .axi3_bvalid(mem_bvalid[3]),
      .axi3_bready(mem_bready[3]),
      .axi3_arid(mem_arid[3]),
      .axi3_araddr(mem_araddr[3]),
      .axi3_arlen(mem_arlen[3]),
      .axi3_arsize(mem_arsize[3]),
      .axi3_arburst(mem_arburst[3]),
      .axi3_arlock(mem_arlock[3]),
      .axi3_arcache(mem_arcache[3]),
      .axi3_arprot(mem_arprot[3]),
      .axi3_arqos(mem_arqos[3]),
      .axi3_arvalid(mem_arvalid[3]),
      .axi3_arready(mem_arready[3]),
      .axi3_rid(mem_rid[3]),
      .axi3_rdata(mem_rdata[3]),
      .axi3_rresp(mem_rresp[3]),
      .axi3_rlast(mem_rlast[3]),
      .axi3_rvalid(mem_rvalid[3]),
      .axi3_rready(mem_rready[3]),

      // requestor 4
      .axi4_awid(mem_awid[4]),
      .axi4_awaddr(mem_awaddr[4]),
      .axi4_awlen(mem_awlen[4]),
      .axi4_awsize(mem_awsize[4]),
      .axi4_awburst(mem_awburst[4]),
      .axi4_awlock(mem_awlock[4]),
      .axi4_awcache(mem_awcache[4]),
      .axi4_awprot(mem_awprot[4]),
      .axi4_awqos(mem_awqos[4]),
      .axi4_awvalid(mem_awvalid[4]),
      .axi4_awready(mem_awready[4]),
      .axi4_wdata(mem_wdata[4]),
      .axi4_wstrb(mem_wstrb[4]),
      .axi4_wlast(mem_wlast[4]),
      .axi4_wvalid(mem_wvalid[4]),
      .axi4_wready(mem_wready[4]),
      .axi4_bid(mem_bid[4]),
      .axi4_bresp(mem_bresp[4]),
      .axi4_bvalid(mem_bvalid[4]),
      .axi4_bready(mem_bready[4]),
      .axi4_arid(mem_arid[4]),
      .axi4_araddr(mem_araddr[4]),
      .axi4_arlen(mem_arlen[4]),
      .axi4_arsize(mem_arsize[4]),
      .axi4_arburst(mem_arburst[4]),
      .axi4_arlock(mem_arlock[4]),
      .axi4_arcache(mem_arcache[4]),
      .axi4_arprot(mem_arprot[4]),
      .axi4_arqos(mem_arqos[4]),
      .axi4_arvalid(mem_arvalid[4]),
      .axi4_arready(mem_arready[4]),
      .axi4_rid(mem_rid[4]),
      .axi4_rdata(mem_rdata[4]),
      .axi4_rresp(mem_rresp[4]),
      .axi4_rlast(mem_rlast[4]),
      .axi4_rvalid(mem_rvalid[4]),
      .axi4_rready(mem_rready[4]),

      // requestor 5
      .axi5_awid(mem_awid[5]),
      .axi5_awaddr(mem_awaddr[5]),
      .axi5_awlen(mem_awlen[5]),
      .axi5_awsize(mem_awsize[5]),
      .axi5_awburst(mem_awburst[5]),
      .axi5_awlock(mem_awlock[5]),
      .axi5_awcache(mem_awcache[5]),
      .axi5_awprot(mem_awprot[5]),
      .axi5_awqos(mem_awqos[5]),
      .axi5_awvalid(mem_awvalid[5]),
      .axi5_awready(mem_awready[5]),
      .axi5_wdata(mem_wdata[5]),
      .axi5_wstrb(mem_wstrb[5]),
      .axi5_wlast(mem_wlast[5]),
      .axi5_wvalid(mem_wvalid[5]),
      .axi5_wready(mem_wready[5]),
      .axi5_bid(mem_bid[5]),
      .axi5_bresp(mem_bresp[5]),
      .axi5_bvalid(mem_bvalid[5]),
      .axi5_bready(mem_bready[5]),
      .axi5_arid(mem_arid[5]),
      .axi5_araddr(mem_araddr[5]),
      .axi5_arlen(mem_arlen[5]),
      .axi5_arsize(mem_arsize[5]),
      .axi5_arburst(mem_arburst[5]),
      .axi5_arlock(mem_arlock[5]),
      .axi5_arcache(mem_arcache[5]),
      .axi5_arprot(mem_arprot[5]),
      .axi5_arqos(mem_arqos[5]),
      .axi5_arvalid(mem_arvalid[5]),
      .axi5_arready(mem_arready[5]),
      .axi5_rid(mem_rid[5]),
      .axi5_rdata(mem_rdata[5]),
      .axi5_rresp(mem_rresp[5]),
      .axi5_rlast(mem_rlast[5]),
      .axi5_rvalid(mem_rvalid[5]),
      .axi5_rready(mem_rready[5]),

      // requestor 6
      .axi6_awid(mem_awid[6]),
      .axi6_awaddr(mem_awaddr[6]),
      .axi6_awlen(mem_awlen[6]),
      .axi6_awsize(mem_awsize[6]),
      .axi6_awburst(mem_awburst[6]),
      .axi6_awlock(mem_awlock[6]),
      .axi6_awcache(mem_awcache[6]),
      .axi6_awprot(mem_awprot[6]),
      .axi6_awqos(mem_awqos[6]),
      .axi6_awvalid(mem_awvalid[6]),
      .axi6_awready(mem_awready[6]),
      .axi6_wdata(mem_wdata[6]),
      .axi6_wstrb(mem_wstrb[6]),
      .axi6_wlast(mem_wlast[6]),
      .axi6_wvalid(mem_wvalid[6]),
      .axi6_wready(mem_wready[6]),
      .axi6_bid(mem_bid[6]),
      .axi6_bresp(mem_bresp[6]),
      .axi6_bvalid(mem_bvalid[6]),
      .axi6_bready(mem_bready[6]),
      .axi6_arid(mem_arid[6]),
      .axi6_araddr(mem_araddr[6]),
      .axi6_arlen(mem_arlen[6]),
      .axi6_arsize(mem_arsize[6]),
      .axi6_arburst(mem_arburst[6]),
      .axi6_arlock(mem_arlock[6]),
      .axi6_arcache(mem_arcache[6]),
      .axi6_arprot(mem_arprot[6]),
      .axi6_arqos(mem_arqos[6]),
      .axi6_arvalid(mem_arvalid[6]),
      .axi6_arready(mem_arready[6]),
      .axi6_rid(mem_rid[6]),
      .axi6_rdata(mem_rdata[6]),
      .axi6_rresp(mem_rresp[6]),
      .axi6_rlast(mem_rlast[6]),
      .axi6_rvalid(mem_rvalid[6]),
      .axi6_rready(mem_rready[6]),

      // requestor 7
      .axi7_awid(mem_awid[7]),
      .axi7_awaddr(mem_awaddr[7]),
      .axi7_awlen(mem_awlen[7]),
      .axi7_awsize(mem_awsize[7]),
      .axi7_awburst(mem_awburst[7]),
      .axi7_awlock(mem_awlock[7]),
      .axi7_awcache(mem_awcache[7]),
      .axi7_awprot(mem_awprot[7]),
      .axi7_awqos(mem_awqos[7]),
      .axi7_awvalid(mem_awvalid[7]),
      .axi7_awready(mem_awready[7]),
      .axi7_wdata(mem_wdata[7]),
      .axi7_wstrb(mem_wstrb[7]),
      .axi7_wlast(mem_wlast[7]),
      .axi7_wvalid(mem_wvalid[7]),
      .axi7_wready(mem_wready[7]),
      .axi7_bid(mem_bid[7]),
      .axi7_bresp(mem_bresp[7]),
      .axi7_bvalid(mem_bvalid[7]),
      .axi7_bready(mem_bready[7]),
      .axi7_arid(mem_arid[7]),
      .axi7_araddr(mem_araddr[7]),
      .axi7_arlen(mem_arlen[7]),
      .axi7_arsize(mem_arsize[7]),
      .axi7_arburst(mem_arburst[7]),
      .axi7_arlock(mem_arlock[7]),
      .axi7_arcache(mem_arcache[7]),
      .axi7_arprot(mem_arprot[7]),
      .axi7_arqos(mem_arqos[7]),
      .axi7_arvalid(mem_arvalid[7]),
      .axi7_arready(mem_arready[7]),
      .axi7_rid(mem_rid[7]),
      .axi7_rdata(mem_rdata[7]),
      .axi7_rresp(mem_rresp[7]),
      .axi7_rlast(mem_rlast[7]),
      .axi7_rvalid(mem_rvalid[7]),
      .axi7_rready(mem_rready[7]),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .dfi_address      (dfi_address),
      .dfi_bank         (dfi_bank),
      .dfi_bg           (dfi_bg),
      .dfi_act_n        (dfi_act_n),
      .dfi_cs_n         (dfi_cs_n),
      .dfi_cke          (dfi_cke),
      .dfi_odt          (dfi_odt),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_mask  (dfi_wrdata_mask),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_train_start  (dfi_train_start),
      .dfi_train_done   (dfi_train_done),
      .irq              (irq)
  );

  // Requestor ports (g_req[q].axi_*), controller ports seen from the NoC
  // (g_ctrl[q].axi_*, read only) and the master ports of channels 1 to 3
  // (g_mem[k].axi_*) carry flat AXI names, so that an AXI model or monitor
  // can attach to each by the prefix "axi".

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

  // controller ports, mirrors of master ports 0 to 7
  for (genvar q = 0; q < NUM_REQ_P; q++) begin : g_ctrl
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

    assign axi_awid = mem_awid[q];
    assign axi_awaddr = mem_awaddr[q];
    assign axi_awlen = mem_awlen[q];
    assign axi_awsize = mem_awsize[q];
    assign axi_awburst = mem_awburst[q];
    assign axi_awlock = mem_awlock[q];
    assign axi_awcache = mem_awcache[q];
    assign axi_awprot = mem_awprot[q];
    assign axi_awqos = mem_awqos[q];
    assign axi_awvalid = mem_awvalid[q];
    assign axi_awready = mem_awready[q];
    assign axi_wdata = mem_wdata[q];
    assign axi_wstrb = mem_wstrb[q];
    assign axi_wlast = mem_wlast[q];
    assign axi_wvalid = mem_wvalid[q];
    assign axi_wready = mem_wready[q];
    assign axi_bid = mem_bid[q];
    assign axi_bresp = mem_bresp[q];
    assign axi_bvalid = mem_bvalid[q];
    assign axi_bready = mem_bready[q];
    assign axi_arid = mem_arid[q];
    assign axi_araddr = mem_araddr[q];
    assign axi_arlen = mem_arlen[q];
    assign axi_arsize = mem_arsize[q];
    assign axi_arburst = mem_arburst[q];
    assign axi_arlock = mem_arlock[q];
    assign axi_arcache = mem_arcache[q];
    assign axi_arprot = mem_arprot[q];
    assign axi_arqos = mem_arqos[q];
    assign axi_arvalid = mem_arvalid[q];
    assign axi_arready = mem_arready[q];
    assign axi_rid = mem_rid[q];
    assign axi_rdata = mem_rdata[q];
    assign axi_rresp = mem_rresp[q];
    assign axi_rlast = mem_rlast[q];
    assign axi_rvalid = mem_rvalid[q];
    assign axi_rready = mem_rready[q];
  end

  // master ports of channels 1 to 3 for the memory models, k = channel * requestors + requestor
  for (genvar k = NUM_REQ_P; k < NUM_MST_P; k++) begin : g_mem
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
