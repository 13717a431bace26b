// Memory network interface

module bfy_noc_ni_mem
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CH_P   = 0,
    parameter  int unsigned NX_P   = NOC_NX,
    parameter  int unsigned NY_P   = NOC_NY,
    localparam int unsigned CONN_P = NX_P * (NY_P - 1)
) (
    input logic clk,
    input logic rst_n,

    // AXI4 masters toward the controller, index = requestor
    output logic [CONN_P-1:0][       NOC_ID_W-1:0] ni_mem_awid,
    output logic [CONN_P-1:0][NOC_CTRL_ADDR_W-1:0] ni_mem_awaddr,
    output logic [CONN_P-1:0][      NOC_LEN_W-1:0] ni_mem_awlen,
    output logic [CONN_P-1:0][     NOC_SIZE_W-1:0] ni_mem_awsize,
    output logic [CONN_P-1:0][    NOC_BURST_W-1:0] ni_mem_awburst,
    output logic [CONN_P-1:0]                      ni_mem_awlock,
    output logic [CONN_P-1:0][    NOC_CACHE_W-1:0] ni_mem_awcache,
    output logic [CONN_P-1:0][     NOC_PROT_W-1:0] ni_mem_awprot,
    output logic [CONN_P-1:0][      NOC_QOS_W-1:0] ni_mem_awqos,
    output logic [CONN_P-1:0]                      ni_mem_awvalid,
    input  logic [CONN_P-1:0]                      mem_ni_awready,
    output logic [CONN_P-1:0][     NOC_DATA_W-1:0] ni_mem_wdata,
    output logic [CONN_P-1:0][     NOC_STRB_W-1:0] ni_mem_wstrb,
    output logic [CONN_P-1:0]                      ni_mem_wlast,
    output logic [CONN_P-1:0]                      ni_mem_wvalid,
    input  logic [CONN_P-1:0]                      mem_ni_wready,
    input  logic [CONN_P-1:0][       NOC_ID_W-1:0] mem_ni_bid,
    input  logic [CONN_P-1:0][     NOC_RESP_W-1:0] mem_ni_bresp,
    input  logic [CONN_P-1:0]                      mem_ni_bvalid,
    output logic [CONN_P-1:0]                      ni_mem_bready,
    output logic [CONN_P-1:0][       NOC_ID_W-1:0] ni_mem_arid,
    output logic [CONN_P-1:0][NOC_CTRL_ADDR_W-1:0] ni_mem_araddr,
    output logic [CONN_P-1:0][      NOC_LEN_W-1:0] ni_mem_arlen,
    output logic [CONN_P-1:0][     NOC_SIZE_W-1:0] ni_mem_arsize,
    output logic [CONN_P-1:0][    NOC_BURST_W-1:0] ni_mem_arburst,
    output logic [CONN_P-1:0]                      ni_mem_arlock,
    output logic [CONN_P-1:0][    NOC_CACHE_W-1:0] ni_mem_arcache,
    output logic [CONN_P-1:0][     NOC_PROT_W-1:0] ni_mem_arprot,
    output logic [CONN_P-1:0][      NOC_QOS_W-1:0] ni_mem_arqos,
    output logic [CONN_P-1:0]                      ni_mem_arvalid,
    input  logic [CONN_P-1:0]                      mem_ni_arready,
    input  logic [CONN_P-1:0][       NOC_ID_W-1:0] mem_ni_rid,
    input  logic [CONN_P-1:0][     NOC_DATA_W-1:0] mem_ni_rdata,
    input  logic [CONN_P-1:0][     NOC_RESP_W-1:0] mem_ni_rresp,
    input  logic [CONN_P-1:0]                      mem_ni_rlast,
    input  logic [CONN_P-1:0]                      mem_ni_rvalid,
    output logic [CONN_P-1:0]                      ni_mem_rready,

    // configuration
    input bfy_noc_table_t                                   regs_ni_table,
    input logic           [NOC_PERIOD_W-1:0]                regs_ni_period,
    input logic                                             regs_ni_start,
    input logic                                             regs_ni_mon_en,
    input logic           [      CONN_P-1:0][NOC_LAT_W-1:0] regs_ni_bound,

    // router local port
    input  bfy_noc_flit_t router_ni_flit,
    output bfy_noc_flit_t ni_router_flit,

    // monitor and status
    output bfy_noc_lat_t                       ni_regs_lat,
    output logic         [    CONN_P-1:0][1:0] ni_regs_viol_inc,
    output logic         [NOC_SLOT_W-1:0]      ni_regs_slot,
    output logic                               ni_regs_idle
);

  localparam int unsigned NODE = mem_node(CH_P, NX_P, NY_P);

  logic ej_ni_write_valid;
  logic [NOC_PEER_W-1:0] ej_ni_write_peer;
  logic [1:0] ej_ni_write_sub;
  bfy_noc_payload_t ej_ni_write_payload;
  logic ej_inj_credit_valid;
  logic [NOC_PEER_W-1:0] ej_inj_credit_peer;
  bfy_noc_credits_t ej_inj_credits;

  logic [CONN_P-1:0][NOC_RSP_SUBS-1:0] ni_inj_head_valid;
  bfy_noc_payload_t [CONN_P-1:0][NOC_RSP_SUBS-1:0] ni_inj_head_payload;
  logic [CONN_P-1:0][NOC_RSP_SUBS-1:0] inj_ni_head_pop;
  logic [CONN_P-1:0][NOC_REQ_SUBS-1:0] ni_inj_free;
  logic inj_ni_idle;
  logic [CONN_P-1:0] conn_ni_idle;

  // flit decode into the destination buffers
  bfy_noc_eject #(
      .NODE_P(NODE),
      .NX_P  (NX_P),
      .NY_P  (NY_P)
  ) u_eject (
      .router_ej_flit     (router_ni_flit),
      .ej_ni_write_valid  (ej_ni_write_valid),
      .ej_ni_write_peer   (ej_ni_write_peer),
      .ej_ni_write_sub    (ej_ni_write_sub),
      .ej_ni_write_payload(ej_ni_write_payload),
      .ej_inj_credit_valid(ej_inj_credit_valid),
      .ej_inj_credit_peer (ej_inj_credit_peer),
      .ej_inj_credits     (ej_inj_credits)
  );

  // one master per connection
  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_conn
    localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(conn);

    logic conn_write;

    assign conn_write = ej_ni_write_valid && (ej_ni_write_peer == PEER);

    bfy_noc_mem_conn u_conn (
        .clk                  (clk),
        .rst_n                (rst_n),
        .ej_conn_ar_write     (conn_write && (ej_ni_write_sub == 2'(SUB_AR))),
        .ej_conn_aw_write     (conn_write && (ej_ni_write_sub == 2'(SUB_AW))),
        .ej_conn_w_write      (conn_write && (ej_ni_write_sub == 2'(SUB_W))),
        .ej_conn_payload      (ej_ni_write_payload),
        .ni_mem_awid          (ni_mem_awid[conn]),
        .ni_mem_awaddr        (ni_mem_awaddr[conn]),
        .ni_mem_awlen         (ni_mem_awlen[conn]),
        .ni_mem_awsize        (ni_mem_awsize[conn]),
        .ni_mem_awburst       (ni_mem_awburst[conn]),
        .ni_mem_awlock        (ni_mem_awlock[conn]),
        .ni_mem_awcache       (ni_mem_awcache[conn]),
        .ni_mem_awprot        (ni_mem_awprot[conn]),
        .ni_mem_awqos         (ni_mem_awqos[conn]),
        .ni_mem_awvalid       (ni_mem_awvalid[conn]),
        .mem_ni_awready       (mem_ni_awready[conn]),
        .ni_mem_wdata         (ni_mem_wdata[conn]),
        .ni_mem_wstrb         (ni_mem_wstrb[conn]),
        .ni_mem_wlast         (ni_mem_wlast[conn]),
        .ni_mem_wvalid        (ni_mem_wvalid[conn]),
        .mem_ni_wready        (mem_ni_wready[conn]),
        .mem_ni_bid           (mem_ni_bid[conn]),
        .mem_ni_bresp         (mem_ni_bresp[conn]),
        .mem_ni_bvalid        (mem_ni_bvalid[conn]),
        .ni_mem_bready        (ni_mem_bready[conn]),
        .ni_mem_arid          (ni_mem_arid[conn]),
        .ni_mem_araddr        (ni_mem_araddr[conn]),
        .ni_mem_arlen         (ni_mem_arlen[conn]),
        .ni_mem_arsize        (ni_mem_arsize[conn]),
        .ni_mem_arburst       (ni_mem_arburst[conn]),
        .ni_mem_arlock        (ni_mem_arlock[conn]),
        .ni_mem_arcache       (ni_mem_arcache[conn]),
        .ni_mem_arprot        (ni_mem_arprot[conn]),
        .ni_mem_arqos         (ni_mem_arqos[conn]),
        .ni_mem_arvalid       (ni_mem_arvalid[conn]),
        .mem_ni_arready       (mem_ni_arready[conn]),
        .mem_ni_rid           (mem_ni_rid[conn]),
        .mem_ni_rdata         (mem_ni_rdata[conn]),
        .mem_ni_rresp         (mem_ni_rresp[conn]),
        .mem_ni_rlast         (mem_ni_rlast[conn]),
        .mem_ni_rvalid        (mem_ni_rvalid[conn]),
        .ni_mem_rready        (ni_mem_rready[conn]),
        .conn_inj_head_valid  (ni_inj_head_valid[conn]),
        .conn_inj_head_payload(ni_inj_head_payload[conn]),
        .inj_conn_head_pop    (inj_ni_head_pop[conn]),
        .conn_inj_free        (ni_inj_free[conn]),
        .conn_ni_idle         (conn_ni_idle[conn])
    );
  end

  // slot walk, credits and flit build
  bfy_noc_inject #(
      .NODE_P (NODE),
      .NX_P   (NX_P),
      .NY_P   (NY_P),
      .CONN_P (CONN_P),
      .SUBS_P (NOC_RSP_SUBS),
      .RSUBS_P(NOC_REQ_SUBS)
  ) u_inject (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_inj_table     (regs_ni_table),
      .regs_inj_period    (regs_ni_period),
      .regs_inj_start     (regs_ni_start),
      .inj_regs_slot      (ni_regs_slot),
      .ni_inj_head_valid  (ni_inj_head_valid),
      .ni_inj_head_payload(ni_inj_head_payload),
      .inj_ni_head_pop    (inj_ni_head_pop),
      .ni_inj_free        (ni_inj_free),
      .ej_inj_credit_valid(ej_inj_credit_valid),
      .ej_inj_credit_peer (ej_inj_credit_peer),
      .ej_inj_credits     (ej_inj_credits),
      .inj_router_flit    (ni_router_flit),
      .regs_inj_mon_en    (regs_ni_mon_en),
      .regs_inj_bound     (regs_ni_bound),
      .inj_regs_lat       (ni_regs_lat),
      .inj_regs_viol_inc  (ni_regs_viol_inc),
      .inj_regs_idle      (inj_ni_idle)
  );

  assign ni_regs_idle = inj_ni_idle && (&conn_ni_idle);

endmodule
