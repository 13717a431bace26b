// Butterfly-DMC top level

module bfy_dmc_top
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W = AXI_ID_W_DEFAULT
) (
    // core clock and reset
    input logic clk,
    input logic rst_n,

    // APB clock and reset
    input logic pclk,
    input logic presetn,

    // requestor 0
    input logic [AXI_ID_W-1:0] axi0_awid,
    input logic [AXI_ADDR_W-1:0] axi0_awaddr,
    input logic [AXI_LEN_W-1:0] axi0_awlen,
    input logic [AXI_SIZE_W-1:0] axi0_awsize,
    input logic [AXI_BURST_W-1:0] axi0_awburst,
    input logic axi0_awlock,
    input logic [3:0] axi0_awcache,
    input logic [2:0] axi0_awprot,
    input logic [3:0] axi0_awqos,
    input logic axi0_awvalid,
    output logic axi0_awready,
    input logic [AXI_DATA_W-1:0] axi0_wdata,
    input logic [AXI_STRB_W-1:0] axi0_wstrb,
    input logic axi0_wlast,
    input logic axi0_wvalid,
    output logic axi0_wready,
    output logic [AXI_ID_W-1:0] axi0_bid,
    output logic [AXI_RESP_W-1:0] axi0_bresp,
    output logic axi0_bvalid,
    input logic axi0_bready,
    input logic [AXI_ID_W-1:0] axi0_arid,
    input logic [AXI_ADDR_W-1:0] axi0_araddr,
    input logic [AXI_LEN_W-1:0] axi0_arlen,
    input logic [AXI_SIZE_W-1:0] axi0_arsize,
    input logic [AXI_BURST_W-1:0] axi0_arburst,
    input logic axi0_arlock,
    input logic [3:0] axi0_arcache,
    input logic [2:0] axi0_arprot,
    input logic [3:0] axi0_arqos,
    input logic axi0_arvalid,
    output logic axi0_arready,
    output logic [AXI_ID_W-1:0] axi0_rid,
    output logic [AXI_DATA_W-1:0] axi0_rdata,
    output logic [AXI_RESP_W-1:0] axi0_rresp,
    output logic axi0_rlast,
    output logic axi0_rvalid,
    input logic axi0_rready,

    // requestor 1
    input logic [AXI_ID_W-1:0] axi1_awid,
    input logic [AXI_ADDR_W-1:0] axi1_awaddr,
    input logic [AXI_LEN_W-1:0] axi1_awlen,
    input logic [AXI_SIZE_W-1:0] axi1_awsize,
    input logic [AXI_BURST_W-1:0] axi1_awburst,
    input logic axi1_awlock,
    input logic [3:0] axi1_awcache,
    input logic [2:0] axi1_awprot,
    input logic [3:0] axi1_awqos,
    input logic axi1_awvalid,
    output logic axi1_awready,
    input logic [AXI_DATA_W-1:0] axi1_wdata,
    input logic [AXI_STRB_W-1:0] axi1_wstrb,
    input logic axi1_wlast,
    input logic axi1_wvalid,
    output logic axi1_wready,
    output logic [AXI_ID_W-1:0] axi1_bid,
    output logic [AXI_RESP_W-1:0] axi1_bresp,
    output logic axi1_bvalid,
    input logic axi1_bready,
    input logic [AXI_ID_W-1:0] axi1_arid,
    input logic [AXI_ADDR_W-1:0] axi1_araddr,
    input logic [AXI_LEN_W-1:0] axi1_arlen,
    input logic [AXI_SIZE_W-1:0] axi1_arsize,
    input logic [AXI_BURST_W-1:0] axi1_arburst,
    input logic axi1_arlock,
    input logic [3:0] axi1_arcache,
    input logic [2:0] axi1_arprot,
    input logic [3:0] axi1_arqos,
    input logic axi1_arvalid,
    output logic axi1_arready,
    output logic [AXI_ID_W-1:0] axi1_rid,
    output logic [AXI_DATA_W-1:0] axi1_rdata,
    output logic [AXI_RESP_W-1:0] axi1_rresp,
    output logic axi1_rlast,
    output logic axi1_rvalid,
    input logic axi1_rready,

    // requestor 2
    input logic [AXI_ID_W-1:0] axi2_awid,
    input logic [AXI_ADDR_W-1:0] axi2_awaddr,
    input logic [AXI_LEN_W-1:0] axi2_awlen,
    input logic [AXI_SIZE_W-1:0] axi2_awsize,
    input logic [AXI_BURST_W-1:0] axi2_awburst,
    input logic axi2_awlock,
    input logic [3:0] axi2_awcache,
    input logic [2:0] axi2_awprot,
    input logic [3:0] axi2_awqos,
    input logic axi2_awvalid,
    output logic axi2_awready,
    input logic [AXI_DATA_W-1:0] axi2_wdata,
    input logic [AXI_STRB_W-1:0] axi2_wstrb,
    input logic axi2_wlast,
    input logic axi2_wvalid,
    output logic axi2_wready,
    output logic [AXI_ID_W-1:0] axi2_bid,
    output logic [AXI_RESP_W-1:0] axi2_bresp,
    output logic axi2_bvalid,
    input logic axi2_bready,
    input logic [AXI_ID_W-1:0] axi2_arid,
    input logic [AXI_ADDR_W-1:0] axi2_araddr,
    input logic [AXI_LEN_W-1:0] axi2_arlen,
    input logic [AXI_SIZE_W-1:0] axi2_arsize,
    input logic [AXI_BURST_W-1:0] axi2_arburst,
    input logic axi2_arlock,
    input logic [3:0] axi2_arcache,
    input logic [2:0] axi2_arprot,
    input logic [3:0] axi2_arqos,
    input logic axi2_arvalid,
    output logic axi2_arready,
    output logic [AXI_ID_W-1:0] axi2_rid,
    output logic [AXI_DATA_W-1:0] axi2_rdata,
    output logic [AXI_RESP_W-1:0] axi2_rresp,
    output logic axi2_rlast,
    output logic axi2_rvalid,
    input logic axi2_rready,

    // requestor 3
    input logic [AXI_ID_W-1:0] axi3_awid,
    input logic [AXI_ADDR_W-1:0] axi3_awaddr,
    input logic [AXI_LEN_W-1:0] axi3_awlen,
    input logic [AXI_SIZE_W-1:0] axi3_awsize,
    input logic [AXI_BURST_W-1:0] axi3_awburst,
    input logic axi3_awlock,
    input logic [3:0] axi3_awcache,
    input logic [2:0] axi3_awprot,
    input logic [3:0] axi3_awqos,
    input logic axi3_awvalid,
    output logic axi3_awready,
    input logic [AXI_DATA_W-1:0] axi3_wdata,
    input logic [AXI_STRB_W-1:0] axi3_wstrb,
    input logic axi3_wlast,
    input logic axi3_wvalid,
    output logic axi3_wready,
    output logic [AXI_ID_W-1:0] axi3_bid,
    output logic [AXI_RESP_W-1:0] axi3_bresp,
    output logic axi3_bvalid,
    input logic axi3_bready,
    input logic [AXI_ID_W-1:0] axi3_arid,
    input logic [AXI_ADDR_W-1:0] axi3_araddr,
    input logic [AXI_LEN_W-1:0] axi3_arlen,
    input logic [AXI_SIZE_W-1:0] axi3_arsize,
    input logic [AXI_BURST_W-1:0] axi3_arburst,
    input logic axi3_arlock,
    input logic [3:0] axi3_arcache,
    input logic [2:0] axi3_arprot,
    input logic [3:0] axi3_arqos,
    input logic axi3_arvalid,
    output logic axi3_arready,
    output logic [AXI_ID_W-1:0] axi3_rid,
    output logic [AXI_DATA_W-1:0] axi3_rdata,
    output logic [AXI_RESP_W-1:0] axi3_rresp,
    output logic axi3_rlast,
    output logic axi3_rvalid,
    input logic axi3_rready,

    // requestor 4
    input logic [AXI_ID_W-1:0] axi4_awid,
    input logic [AXI_ADDR_W-1:0] axi4_awaddr,
    input logic [AXI_LEN_W-1:0] axi4_awlen,
    input logic [AXI_SIZE_W-1:0] axi4_awsize,
    input logic [AXI_BURST_W-1:0] axi4_awburst,
    input logic axi4_awlock,
    input logic [3:0] axi4_awcache,
    input logic [2:0] axi4_awprot,
    input logic [3:0] axi4_awqos,
    input logic axi4_awvalid,
    output logic axi4_awready,
    input logic [AXI_DATA_W-1:0] axi4_wdata,
    input logic [AXI_STRB_W-1:0] axi4_wstrb,
    input logic axi4_wlast,
    input logic axi4_wvalid,
    output logic axi4_wready,
    output logic [AXI_ID_W-1:0] axi4_bid,
    output logic [AXI_RESP_W-1:0] axi4_bresp,
    output logic axi4_bvalid,
    input logic axi4_bready,
    input logic [AXI_ID_W-1:0] axi4_arid,
    input logic [AXI_ADDR_W-1:0] axi4_araddr,
    input logic [AXI_LEN_W-1:0] axi4_arlen,
    input logic [AXI_SIZE_W-1:0] axi4_arsize,
    input logic [AXI_BURST_W-1:0] axi4_arburst,
    input logic axi4_arlock,
    input logic [3:0] axi4_arcache,
    input logic [2:0] axi4_arprot,
    input logic [3:0] axi4_arqos,
    input logic axi4_arvalid,
    output logic axi4_arready,
    output logic [AXI_ID_W-1:0] axi4_rid,
    output logic [AXI_DATA_W-1:0] axi4_rdata,
    output logic [AXI_RESP_W-1:0] axi4_rresp,
    output logic axi4_rlast,
    output logic axi4_rvalid,
    input logic axi4_rready,

    // requestor 5
    input logic [AXI_ID_W-1:0] axi5_awid,
    input logic [AXI_ADDR_W-1:0] axi5_awaddr,
    input logic [AXI_LEN_W-1:0] axi5_awlen,
    input logic [AXI_SIZE_W-1:0] axi5_awsize,
    input logic [AXI_BURST_W-1:0] axi5_awburst,
    input logic axi5_awlock,
    input logic [3:0] axi5_awcache,
    input logic [2:0] axi5_awprot,
    input logic [3:0] axi5_awqos,
    input logic axi5_awvalid,
    output logic axi5_awready,
    input logic [AXI_DATA_W-1:0] axi5_wdata,
    input logic [AXI_STRB_W-1:0] axi5_wstrb,
    input logic axi5_wlast,
    input logic axi5_wvalid,
    output logic axi5_wready,
    output logic [AXI_ID_W-1:0] axi5_bid,
    output logic [AXI_RESP_W-1:0] axi5_bresp,
    output logic axi5_bvalid,
    input logic axi5_bready,
    input logic [AXI_ID_W-1:0] axi5_arid,
    input logic [AXI_ADDR_W-1:0] axi5_araddr,
    input logic [AXI_LEN_W-1:0] axi5_arlen,
    input logic [AXI_SIZE_W-1:0] axi5_arsize,
    input logic [AXI_BURST_W-1:0] axi5_arburst,
    input logic axi5_arlock,
    input logic [3:0] axi5_arcache,
    input logic [2:0] axi5_arprot,
    input logic [3:0] axi5_arqos,
    input logic axi5_arvalid,
    output logic axi5_arready,
    output logic [AXI_ID_W-1:0] axi5_rid,
    output logic [AXI_DATA_W-1:0] axi5_rdata,
    output logic [AXI_RESP_W-1:0] axi5_rresp,
    output logic axi5_rlast,
    output logic axi5_rvalid,
    input logic axi5_rready,

    // requestor 6
    input logic [AXI_ID_W-1:0] axi6_awid,
    input logic [AXI_ADDR_W-1:0] axi6_awaddr,
    input logic [AXI_LEN_W-1:0] axi6_awlen,
    input logic [AXI_SIZE_W-1:0] axi6_awsize,
    input logic [AXI_BURST_W-1:0] axi6_awburst,
    input logic axi6_awlock,
    input logic [3:0] axi6_awcache,
    input logic [2:0] axi6_awprot,
    input logic [3:0] axi6_awqos,
    input logic axi6_awvalid,
    output logic axi6_awready,
    input logic [AXI_DATA_W-1:0] axi6_wdata,
    input logic [AXI_STRB_W-1:0] axi6_wstrb,
    input logic axi6_wlast,
    input logic axi6_wvalid,
    output logic axi6_wready,
    output logic [AXI_ID_W-1:0] axi6_bid,
    output logic [AXI_RESP_W-1:0] axi6_bresp,
    output logic axi6_bvalid,
    input logic axi6_bready,
    input logic [AXI_ID_W-1:0] axi6_arid,
    input logic [AXI_ADDR_W-1:0] axi6_araddr,
    input logic [AXI_LEN_W-1:0] axi6_arlen,
    input logic [AXI_SIZE_W-1:0] axi6_arsize,
    input logic [AXI_BURST_W-1:0] axi6_arburst,
    input logic axi6_arlock,
    input logic [3:0] axi6_arcache,
    input logic [2:0] axi6_arprot,
    input logic [3:0] axi6_arqos,
    input logic axi6_arvalid,
    output logic axi6_arready,
    output logic [AXI_ID_W-1:0] axi6_rid,
    output logic [AXI_DATA_W-1:0] axi6_rdata,
    output logic [AXI_RESP_W-1:0] axi6_rresp,
    output logic axi6_rlast,
    output logic axi6_rvalid,
    input logic axi6_rready,

    // requestor 7
    input logic [AXI_ID_W-1:0] axi7_awid,
    input logic [AXI_ADDR_W-1:0] axi7_awaddr,
    input logic [AXI_LEN_W-1:0] axi7_awlen,
    input logic [AXI_SIZE_W-1:0] axi7_awsize,
    input logic [AXI_BURST_W-1:0] axi7_awburst,
    input logic axi7_awlock,
    input logic [3:0] axi7_awcache,
    input logic [2:0] axi7_awprot,
    input logic [3:0] axi7_awqos,
    input logic axi7_awvalid,
    output logic axi7_awready,
    input logic [AXI_DATA_W-1:0] axi7_wdata,
    input logic [AXI_STRB_W-1:0] axi7_wstrb,
    input logic axi7_wlast,
    input logic axi7_wvalid,
    output logic axi7_wready,
    output logic [AXI_ID_W-1:0] axi7_bid,
    output logic [AXI_RESP_W-1:0] axi7_bresp,
    output logic axi7_bvalid,
    input logic axi7_bready,
    input logic [AXI_ID_W-1:0] axi7_arid,
    input logic [AXI_ADDR_W-1:0] axi7_araddr,
    input logic [AXI_LEN_W-1:0] axi7_arlen,
    input logic [AXI_SIZE_W-1:0] axi7_arsize,
    input logic [AXI_BURST_W-1:0] axi7_arburst,
    input logic axi7_arlock,
    input logic [3:0] axi7_arcache,
    input logic [2:0] axi7_arprot,
    input logic [3:0] axi7_arqos,
    input logic axi7_arvalid,
    output logic axi7_arready,
    output logic [AXI_ID_W-1:0] axi7_rid,
    output logic [AXI_DATA_W-1:0] axi7_rdata,
    output logic [AXI_RESP_W-1:0] axi7_rresp,
    output logic axi7_rlast,
    output logic axi7_rvalid,
    input logic axi7_rready,

    // APB4 register port
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // DFI 1:4 command, phase 0 in the low bits
    output logic [NUM_PHASE-1:0][DFI_ADDR_W-1:0] dfi_address,
    output logic [NUM_PHASE-1:0][BA_W-1:0] dfi_bank,
    output logic [NUM_PHASE-1:0][BG_W-1:0] dfi_bg,
    output logic [NUM_PHASE-1:0] dfi_act_n,
    output logic [NUM_PHASE-1:0] dfi_cs_n,
    output logic [NUM_PHASE-1:0] dfi_cke,
    output logic [NUM_PHASE-1:0] dfi_odt,
    output logic [NUM_PHASE-1:0] dfi_reset_n,

    // DFI 1:4 write data
    output logic [NUM_PHASE-1:0] dfi_wrdata_en,
    output logic [NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_wrdata,
    output logic [NUM_PHASE-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask,

    // DFI 1:4 read data
    output logic [NUM_PHASE-1:0] dfi_rddata_en,
    input logic [NUM_PHASE-1:0][DFI_DATA_W-1:0] dfi_rddata,
    input logic [NUM_PHASE-1:0] dfi_rddata_valid,

    // DFI initialization and training handshakes
    output logic dfi_init_start,
    input  logic dfi_init_complete,
    output logic dfi_train_start,
    input  logic dfi_train_done,

    // interrupt
    output logic irq
);

  // core reset release
  logic core_rst_n;

  bfy_reset_sync u_core_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // requestor port signals as arrays
  logic [NUM_REQ-1:0][AXI_ID_W-1:0] port_axi_awid;
  logic [NUM_REQ-1:0][AXI_ADDR_W-1:0] port_axi_awaddr;
  logic [NUM_REQ-1:0][AXI_LEN_W-1:0] port_axi_awlen;
  logic [NUM_REQ-1:0][AXI_SIZE_W-1:0] port_axi_awsize;
  logic [NUM_REQ-1:0][AXI_BURST_W-1:0] port_axi_awburst;
  logic [NUM_REQ-1:0] port_axi_awlock;
  logic [NUM_REQ-1:0][4-1:0] port_axi_awcache;
  logic [NUM_REQ-1:0][3-1:0] port_axi_awprot;
  logic [NUM_REQ-1:0][4-1:0] port_axi_awqos;
  logic [NUM_REQ-1:0] port_axi_awvalid;
  logic [NUM_REQ-1:0] port_axi_awready;
  logic [NUM_REQ-1:0][AXI_DATA_W-1:0] port_axi_wdata;
  logic [NUM_REQ-1:0][AXI_STRB_W-1:0] port_axi_wstrb;
  logic [NUM_REQ-1:0] port_axi_wlast;
  logic [NUM_REQ-1:0] port_axi_wvalid;
  logic [NUM_REQ-1:0] port_axi_wready;
  logic [NUM_REQ-1:0][AXI_ID_W-1:0] port_axi_bid;
  logic [NUM_REQ-1:0][AXI_RESP_W-1:0] port_axi_bresp;
  logic [NUM_REQ-1:0] port_axi_bvalid;
  logic [NUM_REQ-1:0] port_axi_bready;
  logic [NUM_REQ-1:0][AXI_ID_W-1:0] port_axi_arid;
  logic [NUM_REQ-1:0][AXI_ADDR_W-1:0] port_axi_araddr;
  logic [NUM_REQ-1:0][AXI_LEN_W-1:0] port_axi_arlen;
  logic [NUM_REQ-1:0][AXI_SIZE_W-1:0] port_axi_arsize;
  logic [NUM_REQ-1:0][AXI_BURST_W-1:0] port_axi_arburst;
  logic [NUM_REQ-1:0] port_axi_arlock;
  logic [NUM_REQ-1:0][4-1:0] port_axi_arcache;
  logic [NUM_REQ-1:0][3-1:0] port_axi_arprot;
  logic [NUM_REQ-1:0][4-1:0] port_axi_arqos;
  logic [NUM_REQ-1:0] port_axi_arvalid;
  logic [NUM_REQ-1:0] port_axi_arready;
  logic [NUM_REQ-1:0][AXI_ID_W-1:0] port_axi_rid;
  logic [NUM_REQ-1:0][AXI_DATA_W-1:0] port_axi_rdata;
  logic [NUM_REQ-1:0][AXI_RESP_W-1:0] port_axi_rresp;
  logic [NUM_REQ-1:0] port_axi_rlast;
  logic [NUM_REQ-1:0] port_axi_rvalid;
  logic [NUM_REQ-1:0] port_axi_rready;

  // map named ports onto the arrays
  assign port_axi_awid[0] = axi0_awid;
  assign port_axi_awaddr[0] = axi0_awaddr;
  assign port_axi_awlen[0] = axi0_awlen;
  assign port_axi_awsize[0] = axi0_awsize;
  assign port_axi_awburst[0] = axi0_awburst;
  assign port_axi_awlock[0] = axi0_awlock;
  assign port_axi_awcache[0] = axi0_awcache;
  assign port_axi_awprot[0] = axi0_awprot;
  assign port_axi_awqos[0] = axi0_awqos;
  assign port_axi_awvalid[0] = axi0_awvalid;
  assign axi0_awready = port_axi_awready[0];
  assign port_axi_wdata[0] = axi0_wdata;
  assign port_axi_wstrb[0] = axi0_wstrb;
  assign port_axi_wlast[0] = axi0_wlast;
  assign port_axi_wvalid[0] = axi0_wvalid;
  assign axi0_wready = port_axi_wready[0];
  assign axi0_bid = port_axi_bid[0];
  assign axi0_bresp = port_axi_bresp[0];
  assign axi0_bvalid = port_axi_bvalid[0];
  assign port_axi_bready[0] = axi0_bready;
  assign port_axi_arid[0] = axi0_arid;
  assign port_axi_araddr[0] = axi0_araddr;
  assign port_axi_arlen[0] = axi0_arlen;
  assign port_axi_arsize[0] = axi0_arsize;
  assign port_axi_arburst[0] = axi0_arburst;
  assign port_axi_arlock[0] = axi0_arlock;
  assign port_axi_arcache[0] = axi0_arcache;
  assign port_axi_arprot[0] = axi0_arprot;
  assign port_axi_arqos[0] = axi0_arqos;
  assign port_axi_arvalid[0] = axi0_arvalid;
  assign axi0_arready = port_axi_arready[0];
  assign axi0_rid = port_axi_rid[0];
  assign axi0_rdata = port_axi_rdata[0];
  assign axi0_rresp = port_axi_rresp[0];
  assign axi0_rlast = port_axi_rlast[0];
  assign axi0_rvalid = port_axi_rvalid[0];
  assign port_axi_rready[0] = axi0_rready;
  assign port_axi_awid[1] = axi1_awid;
  assign port_axi_awaddr[1] = axi1_awaddr;
  assign port_axi_awlen[1] = axi1_awlen;
  assign port_axi_awsize[1] = axi1_awsize;
  assign port_axi_awburst[1] = axi1_awburst;
  assign port_axi_awlock[1] = axi1_awlock;
  assign port_axi_awcache[1] = axi1_awcache;
  assign port_axi_awprot[1] = axi1_awprot;
  assign port_axi_awqos[1] = axi1_awqos;
  assign port_axi_awvalid[1] = axi1_awvalid;
  assign axi1_awready = port_axi_awready[1];
  assign port_axi_wdata[1] = axi1_wdata;
  assign port_axi_wstrb[1] = axi1_wstrb;
  assign port_axi_wlast[1] = axi1_wlast;
  assign port_axi_wvalid[1] = axi1_wvalid;
  assign axi1_wready = port_axi_wready[1];
  assign axi1_bid = port_axi_bid[1];
  assign axi1_bresp = port_axi_bresp[1];
  assign axi1_bvalid = port_axi_bvalid[1];
  assign port_axi_bready[1] = axi1_bready;
  assign port_axi_arid[1] = axi1_arid;
  assign port_axi_araddr[1] = axi1_araddr;
  assign port_axi_arlen[1] = axi1_arlen;
  assign port_axi_arsize[1] = axi1_arsize;
  assign port_axi_arburst[1] = axi1_arburst;
  assign port_axi_arlock[1] = axi1_arlock;
  assign port_axi_arcache[1] = axi1_arcache;
  assign port_axi_arprot[1] = axi1_arprot;
  assign port_axi_arqos[1] = axi1_arqos;
  assign port_axi_arvalid[1] = axi1_arvalid;
  assign axi1_arready = port_axi_arready[1];
  assign axi1_rid = port_axi_rid[1];
  assign axi1_rdata = port_axi_rdata[1];
  assign axi1_rresp = port_axi_rresp[1];
  assign axi1_rlast = port_axi_rlast[1];
  assign axi1_rvalid = port_axi_rvalid[1];
  assign port_axi_rready[1] = axi1_rready;
  assign port_axi_awid[2] = axi2_awid;
  assign port_axi_awaddr[2] = axi2_awaddr;
  assign port_axi_awlen[2] = axi2_awlen;
  assign port_axi_awsize[2] = axi2_awsize;
  assign port_axi_awburst[2] = axi2_awburst;
  assign port_axi_awlock[2] = axi2_awlock;
  assign port_axi_awcache[2] = axi2_awcache;
  assign port_axi_awprot[2] = axi2_awprot;
  assign port_axi_awqos[2] = axi2_awqos;
  assign port_axi_awvalid[2] = axi2_awvalid;
  assign axi2_awready = port_axi_awready[2];
  assign port_axi_wdata[2] = axi2_wdata;
  assign port_axi_wstrb[2] = axi2_wstrb;
  assign port_axi_wlast[2] = axi2_wlast;
  assign port_axi_wvalid[2] = axi2_wvalid;
  assign axi2_wready = port_axi_wready[2];
  assign axi2_bid = port_axi_bid[2];
  assign axi2_bresp = port_axi_bresp[2];
  assign axi2_bvalid = port_axi_bvalid[2];
  assign port_axi_bready[2] = axi2_bready;
  assign port_axi_arid[2] = axi2_arid;
  assign port_axi_araddr[2] = axi2_araddr;
  assign port_axi_arlen[2] = axi2_arlen;
  assign port_axi_arsize[2] = axi2_arsize;
  assign port_axi_arburst[2] = axi2_arburst;
  assign port_axi_arlock[2] = axi2_arlock;
  assign port_axi_arcache[2] = axi2_arcache;
  assign port_axi_arprot[2] = axi2_arprot;
  assign port_axi_arqos[2] = axi2_arqos;
  assign port_axi_arvalid[2] = axi2_arvalid;
  assign axi2_arready = port_axi_arready[2];
  assign axi2_rid = port_axi_rid[2];
  assign axi2_rdata = port_axi_rdata[2];
  assign axi2_rresp = port_axi_rresp[2];
  assign axi2_rlast = port_axi_rlast[2];
  assign axi2_rvalid = port_axi_rvalid[2];
  assign port_axi_rready[2] = axi2_rready;
  assign port_axi_awid[3] = axi3_awid;
  assign port_axi_awaddr[3] = axi3_awaddr;
  assign port_axi_awlen[3] = axi3_awlen;
  assign port_axi_awsize[3] = axi3_awsize;
  assign port_axi_awburst[3] = axi3_awburst;
  assign port_axi_awlock[3] = axi3_awlock;
  assign port_axi_awcache[3] = axi3_awcache;
  assign port_axi_awprot[3] = axi3_awprot;
  assign port_axi_awqos[3] = axi3_awqos;
  assign port_axi_awvalid[3] = axi3_awvalid;
  assign axi3_awready = port_axi_awready[3];
  assign port_axi_wdata[3] = axi3_wdata;
  assign port_axi_wstrb[3] = axi3_wstrb;
  assign port_axi_wlast[3] = axi3_wlast;
  assign port_axi_wvalid[3] = axi3_wvalid;
  assign axi3_wready = port_axi_wready[3];
  assign axi3_bid = port_axi_bid[3];
  assign axi3_bresp = port_axi_bresp[3];
  assign axi3_bvalid = port_axi_bvalid[3];
  assign port_axi_bready[3] = axi3_bready;
  assign port_axi_arid[3] = axi3_arid;
  assign port_axi_araddr[3] = axi3_araddr;
  assign port_axi_arlen[3] = axi3_arlen;
  assign port_axi_arsize[3] = axi3_arsize;
  assign port_axi_arburst[3] = axi3_arburst;
  assign port_axi_arlock[3] = axi3_arlock;
  assign port_axi_arcache[3] = axi3_arcache;
  assign port_axi_arprot[3] = axi3_arprot;
  assign port_axi_arqos[3] = axi3_arqos;
  assign port_axi_arvalid[3] = axi3_arvalid;
  assign axi3_arready = port_axi_arready[3];
  assign axi3_rid = port_axi_rid[3];
  assign axi3_rdata = port_axi_rdata[3];
  assign axi3_rresp = port_axi_rresp[3];
  assign axi3_rlast = port_axi_rlast[3];
  assign axi3_rvalid = port_axi_rvalid[3];
  assign port_axi_rready[3] = axi3_rready;
  assign port_axi_awid[4] = axi4_awid;
  assign port_axi_awaddr[4] = axi4_awaddr;
  assign port_axi_awlen[4] = axi4_awlen;
  assign port_axi_awsize[4] = axi4_awsize;
  assign port_axi_awburst[4] = axi4_awburst;
  assign port_axi_awlock[4] = axi4_awlock;
  assign port_axi_awcache[4] = axi4_awcache;
  assign port_axi_awprot[4] = axi4_awprot;
  assign port_axi_awqos[4] = axi4_awqos;
  assign port_axi_awvalid[4] = axi4_awvalid;
  assign axi4_awready = port_axi_awready[4];
  assign port_axi_wdata[4] = axi4_wdata;
  assign port_axi_wstrb[4] = axi4_wstrb;
  assign port_axi_wlast[4] = axi4_wlast;
  assign port_axi_wvalid[4] = axi4_wvalid;
  assign axi4_wready = port_axi_wready[4];
  assign axi4_bid = port_axi_bid[4];
  assign axi4_bresp = port_axi_bresp[4];
  assign axi4_bvalid = port_axi_bvalid[4];
  assign port_axi_bready[4] = axi4_bready;
  assign port_axi_arid[4] = axi4_arid;
  assign port_axi_araddr[4] = axi4_araddr;
  assign port_axi_arlen[4] = axi4_arlen;
  assign port_axi_arsize[4] = axi4_arsize;
  assign port_axi_arburst[4] = axi4_arburst;
  assign port_axi_arlock[4] = axi4_arlock;
  assign port_axi_arcache[4] = axi4_arcache;
  assign port_axi_arprot[4] = axi4_arprot;
  assign port_axi_arqos[4] = axi4_arqos;
  assign port_axi_arvalid[4] = axi4_arvalid;
  assign axi4_arready = port_axi_arready[4];
  assign axi4_rid = port_axi_rid[4];
  assign axi4_rdata = port_axi_rdata[4];
  assign axi4_rresp = port_axi_rresp[4];
  assign axi4_rlast = port_axi_rlast[4];
  assign axi4_rvalid = port_axi_rvalid[4];
  assign port_axi_rready[4] = axi4_rready;
  assign port_axi_awid[5] = axi5_awid;
  assign port_axi_awaddr[5] = axi5_awaddr;
  assign port_axi_awlen[5] = axi5_awlen;
  assign port_axi_awsize[5] = axi5_awsize;
  assign port_axi_awburst[5] = axi5_awburst;
  assign port_axi_awlock[5] = axi5_awlock;
  assign port_axi_awcache[5] = axi5_awcache;
  assign port_axi_awprot[5] = axi5_awprot;
  assign port_axi_awqos[5] = axi5_awqos;
  assign port_axi_awvalid[5] = axi5_awvalid;
  assign axi5_awready = port_axi_awready[5];
  assign port_axi_wdata[5] = axi5_wdata;
  assign port_axi_wstrb[5] = axi5_wstrb;
  assign port_axi_wlast[5] = axi5_wlast;
  assign port_axi_wvalid[5] = axi5_wvalid;
  assign axi5_wready = port_axi_wready[5];
  assign axi5_bid = port_axi_bid[5];
  assign axi5_bresp = port_axi_bresp[5];
  assign axi5_bvalid = port_axi_bvalid[5];
  assign port_axi_bready[5] = axi5_bready;
  assign port_axi_arid[5] = axi5_arid;
  assign port_axi_araddr[5] = axi5_araddr;
  assign port_axi_arlen[5] = axi5_arlen;
  assign port_axi_arsize[5] = axi5_arsize;
  assign port_axi_arburst[5] = axi5_arburst;
  assign port_axi_arlock[5] = axi5_arlock;
  assign port_axi_arcache[5] = axi5_arcache;
  assign port_axi_arprot[5] = axi5_arprot;
  assign port_axi_arqos[5] = axi5_arqos;
  assign port_axi_arvalid[5] = axi5_arvalid;
  assign axi5_arready = port_axi_arready[5];
  assign axi5_rid = port_axi_rid[5];
  assign axi5_rdata = port_axi_rdata[5];
  assign axi5_rresp = port_axi_rresp[5];
  assign axi5_rlast = port_axi_rlast[5];
  assign axi5_rvalid = port_axi_rvalid[5];
  assign port_axi_rready[5] = axi5_rready;
  assign port_axi_awid[6] = axi6_awid;
  assign port_axi_awaddr[6] = axi6_awaddr;
  assign port_axi_awlen[6] = axi6_awlen;
  assign port_axi_awsize[6] = axi6_awsize;
  assign port_axi_awburst[6] = axi6_awburst;
  assign port_axi_awlock[6] = axi6_awlock;
  assign port_axi_awcache[6] = axi6_awcache;
  assign port_axi_awprot[6] = axi6_awprot;
  assign port_axi_awqos[6] = axi6_awqos;
  assign port_axi_awvalid[6] = axi6_awvalid;
  assign axi6_awready = port_axi_awready[6];
  assign port_axi_wdata[6] = axi6_wdata;
  assign port_axi_wstrb[6] = axi6_wstrb;
  assign port_axi_wlast[6] = axi6_wlast;
  assign port_axi_wvalid[6] = axi6_wvalid;
  assign axi6_wready = port_axi_wready[6];
  assign axi6_bid = port_axi_bid[6];
  assign axi6_bresp = port_axi_bresp[6];
  assign axi6_bvalid = port_axi_bvalid[6];
  assign port_axi_bready[6] = axi6_bready;
  assign port_axi_arid[6] = axi6_arid;
  assign port_axi_araddr[6] = axi6_araddr;
  assign port_axi_arlen[6] = axi6_arlen;
  assign port_axi_arsize[6] = axi6_arsize;
  assign port_axi_arburst[6] = axi6_arburst;
  assign port_axi_arlock[6] = axi6_arlock;
  assign port_axi_arcache[6] = axi6_arcache;
  assign port_axi_arprot[6] = axi6_arprot;
  assign port_axi_arqos[6] = axi6_arqos;
  assign port_axi_arvalid[6] = axi6_arvalid;
  assign axi6_arready = port_axi_arready[6];
  assign axi6_rid = port_axi_rid[6];
  assign axi6_rdata = port_axi_rdata[6];
  assign axi6_rresp = port_axi_rresp[6];
  assign axi6_rlast = port_axi_rlast[6];
  assign axi6_rvalid = port_axi_rvalid[6];
  assign port_axi_rready[6] = axi6_rready;
  assign port_axi_awid[7] = axi7_awid;
  assign port_axi_awaddr[7] = axi7_awaddr;
  assign port_axi_awlen[7] = axi7_awlen;
  assign port_axi_awsize[7] = axi7_awsize;
  assign port_axi_awburst[7] = axi7_awburst;
  assign port_axi_awlock[7] = axi7_awlock;
  assign port_axi_awcache[7] = axi7_awcache;
  assign port_axi_awprot[7] = axi7_awprot;
  assign port_axi_awqos[7] = axi7_awqos;
  assign port_axi_awvalid[7] = axi7_awvalid;
  assign axi7_awready = port_axi_awready[7];
  assign port_axi_wdata[7] = axi7_wdata;
  assign port_axi_wstrb[7] = axi7_wstrb;
  assign port_axi_wlast[7] = axi7_wlast;
  assign port_axi_wvalid[7] = axi7_wvalid;
  assign axi7_wready = port_axi_wready[7];
  assign axi7_bid = port_axi_bid[7];
  assign axi7_bresp = port_axi_bresp[7];
  assign axi7_bvalid = port_axi_bvalid[7];
  assign port_axi_bready[7] = axi7_bready;
  assign port_axi_arid[7] = axi7_arid;
  assign port_axi_araddr[7] = axi7_araddr;
  assign port_axi_arlen[7] = axi7_arlen;
  assign port_axi_arsize[7] = axi7_arsize;
  assign port_axi_arburst[7] = axi7_arburst;
  assign port_axi_arlock[7] = axi7_arlock;
  assign port_axi_arcache[7] = axi7_arcache;
  assign port_axi_arprot[7] = axi7_arprot;
  assign port_axi_arqos[7] = axi7_arqos;
  assign port_axi_arvalid[7] = axi7_arvalid;
  assign axi7_arready = port_axi_arready[7];
  assign axi7_rid = port_axi_rid[7];
  assign axi7_rdata = port_axi_rdata[7];
  assign axi7_rresp = port_axi_rresp[7];
  assign axi7_rlast = port_axi_rlast[7];
  assign axi7_rvalid = port_axi_rvalid[7];
  assign port_axi_rready[7] = axi7_rready;

  // configuration and status
  bfy_timing_t cfg_timing;
  bfy_dfi_timing_t cfg_dfi_timing;
  logic [NUM_MR-1:0][MR_W-1:0] cfg_mr;
  logic [NUM_REQ-1:0][NUM_BANK-1:0] cfg_part;
  logic cfg_train_en;
  logic cfg_mon_en;
  logic [NUM_REQ-1:0][NUM_CLASS-1:0][LAT_W-1:0] cfg_bound;
  logic [REF_DELAY_W-1:0] cfg_ref_limit;
  logic regs_mon_clear;
  logic regs_sched_init_start;
  logic regs_sched_reseq_start;
  logic regs_sched_reseq_mrs;
  logic regs_port_open;
  logic regs_port_drain;
  logic sched_regs_init_done;
  logic sched_regs_init_busy;
  logic sched_regs_reseq_busy;
  logic sched_regs_ref_pending;
  logic sched_regs_idle;
  logic [NUM_REQ-1:0] port_regs_idle;
  logic wdp_regs_idle;
  logic rdp_regs_idle;
  logic rdp_regs_rd_missing;
  logic rdp_regs_rd_stray;

  // register bridge
  logic bridge_regs_req_valid;
  logic bridge_regs_req_write;
  logic [APB_ADDR_W-1:0] bridge_regs_req_addr;
  logic [APB_DATA_W-1:0] bridge_regs_req_wdata;
  logic [APB_DATA_W/8-1:0] bridge_regs_req_strb;
  logic [APB_DATA_W-1:0] regs_bridge_resp_rdata;
  logic regs_bridge_resp_err;

  // monitor results
  logic [NUM_REQ-1:0][NUM_CLASS-1:0][LAT_W-1:0] mon_regs_maxlat;
  logic [NUM_REQ-1:0][VIOL_CNT_W-1:0] mon_regs_viol_cnt;
  logic [NUM_REQ-1:0] mon_regs_viol_set;
  logic [REF_DELAY_W-1:0] mon_regs_ref_max;
  logic mon_regs_ref_late;
  logic sched_mon_ref_done;
  logic [REF_DELAY_W-1:0] sched_mon_ref_delay;

  // scheduler and data path links
  logic [NUM_REQ-1:0] port_sched_acc_valid;
  bfy_access_t [NUM_REQ-1:0] port_sched_acc;
  logic [NUM_REQ-1:0] sched_port_acc_ready;
  logic [NUM_REQ-1:0] wdp_port_line_read;
  logic [BUF_IDX_W-1:0] wdp_port_line_idx;
  bfy_wline_t [NUM_REQ-1:0] port_wdp_line;
  logic [NUM_REQ-1:0] wdp_port_wr_done;
  bfy_rline_t rdp_port_rline;
  logic [NUM_REQ-1:0] rdp_mon_rd_done;
  bfy_issue_t [NUM_PHASE-1:0] sched_issue;
  bfy_start_t [NUM_REQ-1:0] sched_mon_start;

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
  bfy_regs u_regs (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .bridge_regs_req_valid (bridge_regs_req_valid),
      .bridge_regs_req_write (bridge_regs_req_write),
      .bridge_regs_req_addr  (bridge_regs_req_addr),
      .bridge_regs_req_wdata (bridge_regs_req_wdata),
      .bridge_regs_req_strb  (bridge_regs_req_strb),
      .regs_bridge_resp_rdata(regs_bridge_resp_rdata),
      .regs_bridge_resp_err  (regs_bridge_resp_err),
      .cfg_timing            (cfg_timing),
      .cfg_dfi_timing        (cfg_dfi_timing),
      .cfg_mr                (cfg_mr),
      .cfg_part              (cfg_part),
      .cfg_train_en          (cfg_train_en),
      .cfg_mon_en            (cfg_mon_en),
      .cfg_bound             (cfg_bound),
      .cfg_ref_limit         (cfg_ref_limit),
      .regs_mon_clear        (regs_mon_clear),
      .regs_sched_init_start (regs_sched_init_start),
      .regs_sched_reseq_start(regs_sched_reseq_start),
      .regs_sched_reseq_mrs  (regs_sched_reseq_mrs),
      .regs_port_open        (regs_port_open),
      .regs_port_drain       (regs_port_drain),
      .sched_regs_init_done  (sched_regs_init_done),
      .sched_regs_init_busy  (sched_regs_init_busy),
      .sched_regs_reseq_busy (sched_regs_reseq_busy),
      .sched_regs_ref_pending(sched_regs_ref_pending),
      .sched_regs_idle       (sched_regs_idle),
      .port_regs_idle        (port_regs_idle),
      .wdp_regs_idle         (wdp_regs_idle),
      .rdp_regs_idle         (rdp_regs_idle),
      .rdp_regs_rd_missing   (rdp_regs_rd_missing),
      .rdp_regs_rd_stray     (rdp_regs_rd_stray),
      .mon_regs_maxlat       (mon_regs_maxlat),
      .mon_regs_viol_cnt     (mon_regs_viol_cnt),
      .mon_regs_viol_set     (mon_regs_viol_set),
      .mon_regs_ref_max      (mon_regs_ref_max),
      .mon_regs_ref_late     (mon_regs_ref_late),
      .irq                   (irq)
  );

  // requestor ports
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_port
    bfy_axi_port #(
        .AXI_ID_W (AXI_ID_W),
        .REQ_INDEX(r)
    ) u_port (
        .clk                 (clk),
        .rst_n               (core_rst_n),
        .s_axi_awid          (port_axi_awid[r]),
        .s_axi_awaddr        (port_axi_awaddr[r]),
        .s_axi_awlen         (port_axi_awlen[r]),
        .s_axi_awsize        (port_axi_awsize[r]),
        .s_axi_awburst       (port_axi_awburst[r]),
        .s_axi_awlock        (port_axi_awlock[r]),
        .s_axi_awcache       (port_axi_awcache[r]),
        .s_axi_awprot        (port_axi_awprot[r]),
        .s_axi_awqos         (port_axi_awqos[r]),
        .s_axi_awvalid       (port_axi_awvalid[r]),
        .s_axi_awready       (port_axi_awready[r]),
        .s_axi_wdata         (port_axi_wdata[r]),
        .s_axi_wstrb         (port_axi_wstrb[r]),
        .s_axi_wlast         (port_axi_wlast[r]),
        .s_axi_wvalid        (port_axi_wvalid[r]),
        .s_axi_wready        (port_axi_wready[r]),
        .s_axi_bid           (port_axi_bid[r]),
        .s_axi_bresp         (port_axi_bresp[r]),
        .s_axi_bvalid        (port_axi_bvalid[r]),
        .s_axi_bready        (port_axi_bready[r]),
        .s_axi_arid          (port_axi_arid[r]),
        .s_axi_araddr        (port_axi_araddr[r]),
        .s_axi_arlen         (port_axi_arlen[r]),
        .s_axi_arsize        (port_axi_arsize[r]),
        .s_axi_arburst       (port_axi_arburst[r]),
        .s_axi_arlock        (port_axi_arlock[r]),
        .s_axi_arcache       (port_axi_arcache[r]),
        .s_axi_arprot        (port_axi_arprot[r]),
        .s_axi_arqos         (port_axi_arqos[r]),
        .s_axi_arvalid       (port_axi_arvalid[r]),
        .s_axi_arready       (port_axi_arready[r]),
        .s_axi_rid           (port_axi_rid[r]),
        .s_axi_rdata         (port_axi_rdata[r]),
        .s_axi_rresp         (port_axi_rresp[r]),
        .s_axi_rlast         (port_axi_rlast[r]),
        .s_axi_rvalid        (port_axi_rvalid[r]),
        .s_axi_rready        (port_axi_rready[r]),
        .cfg_part_mask       (cfg_part[r]),
        .regs_port_open      (regs_port_open),
        .regs_port_drain     (regs_port_drain),
        .port_regs_idle      (port_regs_idle[r]),
        .port_sched_acc_valid(port_sched_acc_valid[r]),
        .port_sched_acc      (port_sched_acc[r]),
        .sched_port_acc_ready(sched_port_acc_ready[r]),
        .wdp_port_line_read  (wdp_port_line_read[r]),
        .wdp_port_line_idx   (wdp_port_line_idx),
        .port_wdp_line       (port_wdp_line[r]),
        .wdp_port_wr_done    (wdp_port_wr_done[r]),
        .rdp_port_rline      (rdp_port_rline)
    );
  end

  // scheduler
  bfy_sched u_sched (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .cfg_timing            (cfg_timing),
      .cfg_mr                (cfg_mr),
      .cfg_part              (cfg_part),
      .cfg_train_en          (cfg_train_en),
      .regs_sched_init_start (regs_sched_init_start),
      .regs_sched_reseq_start(regs_sched_reseq_start),
      .regs_sched_reseq_mrs  (regs_sched_reseq_mrs),
      .sched_regs_init_done  (sched_regs_init_done),
      .sched_regs_init_busy  (sched_regs_init_busy),
      .sched_regs_reseq_busy (sched_regs_reseq_busy),
      .sched_regs_ref_pending(sched_regs_ref_pending),
      .sched_mon_ref_done    (sched_mon_ref_done),
      .sched_mon_ref_delay   (sched_mon_ref_delay),
      .sched_regs_idle       (sched_regs_idle),
      .port_sched_acc_valid  (port_sched_acc_valid),
      .port_sched_acc        (port_sched_acc),
      .sched_port_acc_ready  (sched_port_acc_ready),
      .sched_issue           (sched_issue),
      .sched_mon_start       (sched_mon_start),
      .dfi_address           (dfi_address),
      .dfi_bank              (dfi_bank),
      .dfi_bg                (dfi_bg),
      .dfi_act_n             (dfi_act_n),
      .dfi_cs_n              (dfi_cs_n),
      .dfi_cke               (dfi_cke),
      .dfi_odt               (dfi_odt),
      .dfi_reset_n           (dfi_reset_n),
      .dfi_init_start        (dfi_init_start),
      .dfi_init_complete     (dfi_init_complete),
      .dfi_train_start       (dfi_train_start),
      .dfi_train_done        (dfi_train_done)
  );

  // write data path
  bfy_wdata_path u_wdata_path (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .cfg_dfi_timing    (cfg_dfi_timing),
      .sched_issue       (sched_issue),
      .wdp_port_line_read(wdp_port_line_read),
      .wdp_port_line_idx (wdp_port_line_idx),
      .port_wdp_line     (port_wdp_line),
      .wdp_port_wr_done  (wdp_port_wr_done),
      .dfi_wrdata_en     (dfi_wrdata_en),
      .dfi_wrdata        (dfi_wrdata),
      .dfi_wrdata_mask   (dfi_wrdata_mask),
      .wdp_regs_idle     (wdp_regs_idle)
  );

  // read data path
  bfy_rdata_path u_rdata_path (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .cfg_dfi_timing     (cfg_dfi_timing),
      .regs_init_done     (sched_regs_init_done),
      .sched_issue        (sched_issue),
      .dfi_rddata_en      (dfi_rddata_en),
      .dfi_rddata         (dfi_rddata),
      .dfi_rddata_valid   (dfi_rddata_valid),
      .rdp_port_rline     (rdp_port_rline),
      .rdp_mon_rd_done    (rdp_mon_rd_done),
      .rdp_regs_rd_missing(rdp_regs_rd_missing),
      .rdp_regs_rd_stray  (rdp_regs_rd_stray),
      .rdp_regs_idle      (rdp_regs_idle)
  );

  // latency monitor
  bfy_lat_mon u_lat_mon (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .sched_mon_start    (sched_mon_start),
      .wdp_mon_wr_done    (wdp_port_wr_done),
      .rdp_mon_rd_done    (rdp_mon_rd_done),
      .cfg_bound          (cfg_bound),
      .cfg_mon_en         (cfg_mon_en),
      .regs_mon_clear     (regs_mon_clear),
      .sched_mon_ref_done (sched_mon_ref_done),
      .sched_mon_ref_delay(sched_mon_ref_delay),
      .cfg_ref_limit      (cfg_ref_limit),
      .mon_regs_maxlat    (mon_regs_maxlat),
      .mon_regs_viol_cnt  (mon_regs_viol_cnt),
      .mon_regs_viol_set  (mon_regs_viol_set),
      .mon_regs_ref_max   (mon_regs_ref_max),
      .mon_regs_ref_late  (mon_regs_ref_late)
  );

endmodule
