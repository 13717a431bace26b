// Requestor network interface

// The read side's take and channel are for the checker only.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on

module bfy_noc_ni_req
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned REQ_P  = 0,
    parameter  int unsigned NX_P   = NOC_NX,
    parameter  int unsigned NY_P   = NOC_NY,
    localparam int unsigned CONN_P = NX_P
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave of the requestor
    input  logic [   NOC_ID_W-1:0] req_ni_awid,
    input  logic [ NOC_ADDR_W-1:0] req_ni_awaddr,
    input  logic [  NOC_LEN_W-1:0] req_ni_awlen,
    input  logic [ NOC_SIZE_W-1:0] req_ni_awsize,
    input  logic [NOC_BURST_W-1:0] req_ni_awburst,
    input  logic                   req_ni_awlock,
    input  logic [NOC_CACHE_W-1:0] req_ni_awcache,
    input  logic [ NOC_PROT_W-1:0] req_ni_awprot,
    input  logic [  NOC_QOS_W-1:0] req_ni_awqos,
    input  logic                   req_ni_awvalid,
    output logic                   ni_req_awready,
    input  logic [ NOC_DATA_W-1:0] req_ni_wdata,
    input  logic [ NOC_STRB_W-1:0] req_ni_wstrb,
    input  logic                   req_ni_wlast,
    input  logic                   req_ni_wvalid,
    output logic                   ni_req_wready,
    output logic [   NOC_ID_W-1:0] ni_req_bid,
    output logic [ NOC_RESP_W-1:0] ni_req_bresp,
    output logic                   ni_req_bvalid,
    input  logic                   req_ni_bready,
    input  logic [   NOC_ID_W-1:0] req_ni_arid,
    input  logic [ NOC_ADDR_W-1:0] req_ni_araddr,
    input  logic [  NOC_LEN_W-1:0] req_ni_arlen,
    input  logic [ NOC_SIZE_W-1:0] req_ni_arsize,
    input  logic [NOC_BURST_W-1:0] req_ni_arburst,
    input  logic                   req_ni_arlock,
    input  logic [NOC_CACHE_W-1:0] req_ni_arcache,
    input  logic [ NOC_PROT_W-1:0] req_ni_arprot,
    input  logic [  NOC_QOS_W-1:0] req_ni_arqos,
    input  logic                   req_ni_arvalid,
    output logic                   ni_req_arready,
    output logic [   NOC_ID_W-1:0] ni_req_rid,
    output logic [ NOC_DATA_W-1:0] ni_req_rdata,
    output logic [ NOC_RESP_W-1:0] ni_req_rresp,
    output logic                   ni_req_rlast,
    output logic                   ni_req_rvalid,
    input  logic                   req_ni_rready,

    // configuration
    input bfy_noc_table_t                                     regs_ni_table,
    input logic           [  NOC_PERIOD_W-1:0]                regs_ni_period,
    input logic                                               regs_ni_start,
    input logic                                               regs_ni_run,
    input logic           [NOC_CHAN_POS_W-1:0]                regs_ni_chan_pos,
    input logic                                               regs_ni_mon_en,
    input logic           [        CONN_P-1:0][NOC_LAT_W-1:0] regs_ni_bound,

    // router local port
    input  bfy_noc_flit_t router_ni_flit,
    output bfy_noc_flit_t ni_router_flit,

    // monitor and status
    output bfy_noc_lat_t                       ni_regs_lat,
    output logic         [    CONN_P-1:0][1:0] ni_regs_viol_inc,
    output logic         [NOC_SLOT_W-1:0]      ni_regs_slot,
    output logic                               ni_regs_idle
);

  localparam int unsigned NODE = req_node(REQ_P, NX_P, NY_P);
  localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1;

  // acceptance gates
  logic started_q;
  logic running;
  logic live_q;
  logic ar_open;
  logic aw_open;
  logic aw_route_ready;
  logic w_pending;

  // address channels
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_take;
  logic [CONN_W-1:0] ar_take_chan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_take;
  logic [CONN_W-1:0] aw_take_chan;
  logic [CONN_P-1:0] ar_head_valid;
  bfy_noc_payload_t [CONN_P-1:0] ar_head_payload;
  logic [CONN_P-1:0] aw_head_valid;
  bfy_noc_payload_t [CONN_P-1:0] aw_head_payload;
  logic [CONN_P-1:0] w_head_valid;
  bfy_noc_payload_t [CONN_P-1:0] w_head_payload;
  logic [CONN_P-1:0] ar_pop;
  logic [CONN_P-1:0] aw_pop;
  logic [CONN_P-1:0] w_pop;

  // responses
  logic r_done_valid;
  logic [NOC_ID_W-1:0] r_done_id;
  logic b_done;
  logic [CONN_P-1:0] r_free;
  logic [CONN_P-1:0] b_free;

  // inject and eject
  logic [CONN_P-1:0][NOC_REQ_SUBS-1:0] ni_inj_head_valid;
  bfy_noc_payload_t [CONN_P-1:0][NOC_REQ_SUBS-1:0] ni_inj_head_payload;
  logic [CONN_P-1:0][NOC_REQ_SUBS-1:0] inj_ni_head_pop;
  logic [CONN_P-1:0][NOC_RSP_SUBS-1:0] ni_inj_free;
  logic ej_inj_credit_valid;
  logic [NOC_PEER_W-1:0] ej_inj_credit_peer;
  bfy_noc_credits_t ej_inj_credits;
  logic ej_ni_write_valid;
  // A requestor NI's peers are channels, and the checker keeps the peer
  // below CONN_P.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOC_PEER_W-1:0] ej_ni_write_peer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] ej_ni_write_sub;
  bfy_noc_payload_t ej_ni_write_payload;

  // idle parts
  logic inj_ni_idle;
  logic rd_idle;
  logic wr_idle;
  logic wpack_idle;
  logic rret_idle;
  logic bret_idle;

  // A restart opens the port with the slot counters, not with the run bit,
  // which rises while the start pulse is still on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b1;
    end else if (regs_ni_start || !regs_ni_run) begin
      started_q <= regs_ni_start;
    end
  end

  assign running = regs_ni_run && started_q;

  // Open the ports from a flop one cycle after reset, so that the reset net
  // never reaches a ready output as logic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // A stop refuses AR too, unless a write waits for data that its master may
  // fetch with a read.
  assign aw_open = live_q && running && aw_route_ready;
  assign ar_open = live_q && (running || w_pending);

  // read requests
  bfy_noc_req_addr #(
      .CONN_P       (CONN_P),
      .OUTSTANDING_P(NOC_RD_OUTSTANDING)
  ) u_rd_addr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_addr_valid       (req_ni_arvalid),
      .addr_req_ready       (ni_req_arready),
      .req_addr_id          (req_ni_arid),
      .req_addr_addr        (req_ni_araddr),
      .req_addr_len         (req_ni_arlen),
      .req_addr_size        (req_ni_arsize),
      .req_addr_burst       (req_ni_arburst),
      .req_addr_lock        (req_ni_arlock),
      .req_addr_cache       (req_ni_arcache),
      .req_addr_prot        (req_ni_arprot),
      .req_addr_qos         (req_ni_arqos),
      .regs_addr_chan_pos   (regs_ni_chan_pos),
      .ni_addr_open         (ar_open),
      .addr_ni_take         (ar_take),
      .addr_ni_take_chan    (ar_take_chan),
      .ni_addr_done_valid   (r_done_valid),
      .ni_addr_done_id      (r_done_id),
      .addr_inj_head_valid  (ar_head_valid),
      .addr_inj_head_payload(ar_head_payload),
      .inj_addr_head_pop    (ar_pop),
      .addr_ni_idle         (rd_idle)
  );

  // write requests
  bfy_noc_req_addr #(
      .CONN_P       (CONN_P),
      .OUTSTANDING_P(NOC_WR_OUTSTANDING)
  ) u_wr_addr (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_addr_valid       (req_ni_awvalid),
      .addr_req_ready       (ni_req_awready),
      .req_addr_id          (req_ni_awid),
      .req_addr_addr        (req_ni_awaddr),
      .req_addr_len         (req_ni_awlen),
      .req_addr_size        (req_ni_awsize),
      .req_addr_burst       (req_ni_awburst),
      .req_addr_lock        (req_ni_awlock),
      .req_addr_cache       (req_ni_awcache),
      .req_addr_prot        (req_ni_awprot),
      .req_addr_qos         (req_ni_awqos),
      .regs_addr_chan_pos   (regs_ni_chan_pos),
      .ni_addr_open         (aw_open),
      .addr_ni_take         (aw_take),
      .addr_ni_take_chan    (aw_take_chan),
      .ni_addr_done_valid   (b_done),
      .ni_addr_done_id      (ni_req_bid),
      .addr_inj_head_valid  (aw_head_valid),
      .addr_inj_head_payload(aw_head_payload),
      .inj_addr_head_pop    (aw_pop),
      .addr_ni_idle         (wr_idle)
  );

  // write data
  bfy_noc_req_wpack #(
      .CONN_P(CONN_P)
  ) u_wpack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ni_wpack_aw_take      (aw_take),
      .wpack_ni_aw_ready     (aw_route_ready),
      .ni_wpack_aw_chan      (aw_take_chan),
      .req_wpack_valid       (req_ni_wvalid),
      .wpack_req_ready       (ni_req_wready),
      .req_wpack_data        (req_ni_wdata),
      .req_wpack_strb        (req_ni_wstrb),
      .req_wpack_last        (req_ni_wlast),
      .ni_wpack_open         (live_q),
      .wpack_ni_pending      (w_pending),
      .wpack_inj_head_valid  (w_head_valid),
      .wpack_inj_head_payload(w_head_payload),
      .inj_wpack_head_pop    (w_pop),
      .wpack_ni_idle         (wpack_idle)
  );

  // read data
  bfy_noc_req_rret #(
      .CONN_P(CONN_P)
  ) u_rret (
      .clk                (clk),
      .rst_n              (rst_n),
      .ej_rret_write_valid(ej_ni_write_valid && (ej_ni_write_sub == 2'(SUB_R))),
      .ej_rret_write_chan (CONN_W'(ej_ni_write_peer)),
      .ej_rret_write_flit (rdata_of_payload(ej_ni_write_payload)),
      .rret_req_valid     (ni_req_rvalid),
      .req_rret_ready     (req_ni_rready),
      .rret_req_id        (ni_req_rid),
      .rret_req_data      (ni_req_rdata),
      .rret_req_resp      (ni_req_rresp),
      .rret_req_last      (ni_req_rlast),
      .rret_inj_free      (r_free),
      .rret_ni_done_valid (r_done_valid),
      .rret_ni_done_id    (r_done_id),
      .rret_ni_idle       (rret_idle)
  );

  // write responses
  bfy_noc_req_bret #(
      .CONN_P(CONN_P)
  ) u_bret (
      .clk                (clk),
      .rst_n              (rst_n),
      .ej_bret_write_valid(ej_ni_write_valid && (ej_ni_write_sub == 2'(SUB_B))),
      .ej_bret_write_chan (CONN_W'(ej_ni_write_peer)),
      .ej_bret_write_resp (bresp_of_payload(ej_ni_write_payload)),
      .bret_req_valid     (ni_req_bvalid),
      .req_bret_ready     (req_ni_bready),
      .bret_req_id        (ni_req_bid),
      .bret_req_resp      (ni_req_bresp),
      .bret_inj_free      (b_free),
      .bret_ni_idle       (bret_idle)
  );

  assign b_done = ni_req_bvalid && req_ni_bready;

  // heads and frees, by connection and sub-channel
  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_conn
    assign ni_inj_head_valid[conn][SUB_AR] = ar_head_valid[conn];
    assign ni_inj_head_valid[conn][SUB_AW] = aw_head_valid[conn];
    assign ni_inj_head_valid[conn][SUB_W] = w_head_valid[conn];
    assign ni_inj_head_payload[conn][SUB_AR] = ar_head_payload[conn];
    assign ni_inj_head_payload[conn][SUB_AW] = aw_head_payload[conn];
    assign ni_inj_head_payload[conn][SUB_W] = w_head_payload[conn];
    assign ar_pop[conn] = inj_ni_head_pop[conn][SUB_AR];
    assign aw_pop[conn] = inj_ni_head_pop[conn][SUB_AW];
    assign w_pop[conn] = inj_ni_head_pop[conn][SUB_W];
    assign ni_inj_free[conn][SUB_R] = r_free[conn];
    assign ni_inj_free[conn][SUB_B] = b_free[conn];
  end

  // slot walk, credits and flit build
  bfy_noc_inject #(
      .NODE_P (NODE),
      .NX_P   (NX_P),
      .NY_P   (NY_P),
      .CONN_P (CONN_P),
      .SUBS_P (NOC_REQ_SUBS),
      .RSUBS_P(NOC_RSP_SUBS)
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

  // flit decode and buffer write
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

  assign ni_regs_idle = inj_ni_idle && rd_idle && wr_idle && wpack_idle && rret_idle && bret_idle;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
