// AXI4 requestor port

module bfy_axi_port
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W  = AXI_ID_W_DEFAULT,
    parameter int unsigned REQ_INDEX = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [   AXI_ID_W-1:0] s_axi_awid,
    input  logic        [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic        [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic        [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic        [AXI_BURST_W-1:0] s_axi_awburst,
    // Exclusive, cache, protection and QoS attributes do not change how an
    // access is served, and WLAST is implied by the burst length.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          s_axi_awlock,
    input  logic        [            3:0] s_axi_awcache,
    input  logic        [            2:0] s_axi_awprot,
    input  logic        [            3:0] s_axi_awqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          s_axi_awvalid,
    output logic                          s_axi_awready,
    input  logic        [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic        [ AXI_STRB_W-1:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          s_axi_wvalid,
    output logic                          s_axi_wready,
    output logic        [   AXI_ID_W-1:0] s_axi_bid,
    output logic        [ AXI_RESP_W-1:0] s_axi_bresp,
    output logic                          s_axi_bvalid,
    input  logic                          s_axi_bready,
    input  logic        [   AXI_ID_W-1:0] s_axi_arid,
    input  logic        [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic        [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic        [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic        [AXI_BURST_W-1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          s_axi_arlock,
    input  logic        [            3:0] s_axi_arcache,
    input  logic        [            2:0] s_axi_arprot,
    input  logic        [            3:0] s_axi_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          s_axi_arvalid,
    output logic                          s_axi_arready,
    output logic        [   AXI_ID_W-1:0] s_axi_rid,
    output logic        [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic        [ AXI_RESP_W-1:0] s_axi_rresp,
    output logic                          s_axi_rlast,
    output logic                          s_axi_rvalid,
    input  logic                          s_axi_rready,
    input  logic        [   NUM_BANK-1:0] cfg_part_mask,
    input  logic                          regs_port_open,
    input  logic                          regs_port_drain,
    output logic                          port_regs_idle,
    output logic                          port_sched_acc_valid,
    output bfy_access_t                   port_sched_acc,
    input  logic                          sched_port_acc_ready,
    input  logic                          wdp_port_line_read,
    input  logic        [  BUF_IDX_W-1:0] wdp_port_line_idx,
    output bfy_wline_t                    port_wdp_line,
    input  logic                          wdp_port_wr_done,
    input  bfy_rline_t                    rdp_port_rline
);

  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned NLINES_W = 8;

  // acceptance gates
  logic port_rdf_open;
  logic port_wrf_aw_open;
  logic port_wrf_w_open;
  logic [AXI_ADDR_W-1:0] map_front_limit;
  logic map_front_none;

  // read side
  logic rdf_str_line_valid;
  logic [LINE_ADDR_W-1:0] rdf_str_line_addr;
  logic str_rdf_line_take;
  logic rdf_rdb_desc_valid;
  logic [AXI_ID_W-1:0] rdf_rdb_desc_id;
  logic [PAGE_W-1:0] rdf_rdb_desc_addr;
  logic [AXI_LEN_W-1:0] rdf_rdb_desc_len;
  logic [AXI_SIZE_W-1:0] rdf_rdb_desc_size;
  logic [AXI_BURST_W-1:0] rdf_rdb_desc_burst;
  logic [AXI_RESP_W-1:0] rdf_rdb_desc_resp;
  logic rdb_rdf_burst_next;
  logic rdb_rdf_burst_done;
  logic rdb_str_line_free;
  logic [BUF_IDX_W-1:0] rdb_str_line_idx;
  logic str_rdb_line_reserve;
  logic rdf_port_split_idle;
  logic rdb_port_fill_idle;

  // write side
  logic wrf_str_line_valid;
  logic [LINE_ADDR_W-1:0] wrf_str_line_addr;
  logic [BUF_IDX_W-1:0] wrf_str_line_idx;
  logic str_wrf_line_take;
  logic wrf_wrb_desc_valid;
  logic wrf_wrb_desc_data_done;
  logic [AXI_ID_W-1:0] wrf_wrb_desc_id;
  logic [AXI_RESP_W-1:0] wrf_wrb_desc_resp;
  logic [NLINES_W-1:0] wrf_wrb_desc_lines;
  logic wrb_wrf_burst_next;
  logic wrb_wrf_burst_done;
  logic wrf_port_data_pending;
  logic wrf_port_line_idle;

  // stream to mapper
  logic str_map_valid;
  logic str_map_write;
  logic [LINE_ADDR_W-1:0] str_map_line_addr;
  logic [BUF_IDX_W-1:0] str_map_buf_idx;
  logic map_str_ready;

  // A drain closes AR too, except while a write waits for data that its
  // master may fetch with a read.
  assign port_wrf_aw_open = regs_port_open && !regs_port_drain;
  assign port_wrf_w_open = regs_port_open;
  assign port_rdf_open = regs_port_open && (!regs_port_drain || wrf_port_data_pending);

  bfy_port_rd_front #(
      .AXI_ID_W(AXI_ID_W)
  ) u_rd_front (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .port_rdf_open      (port_rdf_open),
      .map_front_limit    (map_front_limit),
      .map_front_none     (map_front_none),
      .rdf_str_line_valid (rdf_str_line_valid),
      .rdf_str_line_addr  (rdf_str_line_addr),
      .str_rdf_line_take  (str_rdf_line_take),
      .rdf_rdb_desc_valid (rdf_rdb_desc_valid),
      .rdf_rdb_desc_id    (rdf_rdb_desc_id),
      .rdf_rdb_desc_addr  (rdf_rdb_desc_addr),
      .rdf_rdb_desc_len   (rdf_rdb_desc_len),
      .rdf_rdb_desc_size  (rdf_rdb_desc_size),
      .rdf_rdb_desc_burst (rdf_rdb_desc_burst),
      .rdf_rdb_desc_resp  (rdf_rdb_desc_resp),
      .rdb_rdf_burst_next (rdb_rdf_burst_next),
      .rdb_rdf_burst_done (rdb_rdf_burst_done),
      .rdf_port_split_idle(rdf_port_split_idle)
  );

  bfy_port_rd_back #(
      .AXI_ID_W (AXI_ID_W),
      .REQ_INDEX(REQ_INDEX)
  ) u_rd_back (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .rdf_rdb_desc_valid  (rdf_rdb_desc_valid),
      .rdf_rdb_desc_id     (rdf_rdb_desc_id),
      .rdf_rdb_desc_addr   (rdf_rdb_desc_addr),
      .rdf_rdb_desc_len    (rdf_rdb_desc_len),
      .rdf_rdb_desc_size   (rdf_rdb_desc_size),
      .rdf_rdb_desc_burst  (rdf_rdb_desc_burst),
      .rdf_rdb_desc_resp   (rdf_rdb_desc_resp),
      .rdb_rdf_burst_next  (rdb_rdf_burst_next),
      .rdb_rdf_burst_done  (rdb_rdf_burst_done),
      .rdb_str_line_free   (rdb_str_line_free),
      .rdb_str_line_idx    (rdb_str_line_idx),
      .str_rdb_line_reserve(str_rdb_line_reserve),
      .rdp_port_rline      (rdp_port_rline),
      .rdb_port_fill_idle  (rdb_port_fill_idle)
  );

  bfy_port_wr_front #(
      .AXI_ID_W(AXI_ID_W)
  ) u_wr_front (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_awid            (s_axi_awid),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awlen           (s_axi_awlen),
      .s_axi_awsize          (s_axi_awsize),
      .s_axi_awburst         (s_axi_awburst),
      .s_axi_awvalid         (s_axi_awvalid),
      .s_axi_awready         (s_axi_awready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_wvalid          (s_axi_wvalid),
      .s_axi_wready          (s_axi_wready),
      .port_wrf_aw_open      (port_wrf_aw_open),
      .port_wrf_w_open       (port_wrf_w_open),
      .map_front_limit       (map_front_limit),
      .map_front_none        (map_front_none),
      .wrf_str_line_valid    (wrf_str_line_valid),
      .wrf_str_line_addr     (wrf_str_line_addr),
      .wrf_str_line_idx      (wrf_str_line_idx),
      .str_wrf_line_take     (str_wrf_line_take),
      .wdp_port_line_read    (wdp_port_line_read),
      .wdp_port_line_idx     (wdp_port_line_idx),
      .port_wdp_line         (port_wdp_line),
      .wdp_port_wr_done      (wdp_port_wr_done),
      .wrf_wrb_desc_valid    (wrf_wrb_desc_valid),
      .wrf_wrb_desc_data_done(wrf_wrb_desc_data_done),
      .wrf_wrb_desc_id       (wrf_wrb_desc_id),
      .wrf_wrb_desc_resp     (wrf_wrb_desc_resp),
      .wrf_wrb_desc_lines    (wrf_wrb_desc_lines),
      .wrb_wrf_burst_next    (wrb_wrf_burst_next),
      .wrb_wrf_burst_done    (wrb_wrf_burst_done),
      .wrf_port_data_pending (wrf_port_data_pending),
      .wrf_port_line_idle    (wrf_port_line_idle)
  );

  bfy_port_wr_resp #(
      .AXI_ID_W(AXI_ID_W)
  ) u_wr_resp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_bid             (s_axi_bid),
      .s_axi_bresp           (s_axi_bresp),
      .s_axi_bvalid          (s_axi_bvalid),
      .s_axi_bready          (s_axi_bready),
      .wrf_wrb_desc_valid    (wrf_wrb_desc_valid),
      .wrf_wrb_desc_data_done(wrf_wrb_desc_data_done),
      .wrf_wrb_desc_id       (wrf_wrb_desc_id),
      .wrf_wrb_desc_resp     (wrf_wrb_desc_resp),
      .wrf_wrb_desc_lines    (wrf_wrb_desc_lines),
      .wrb_wrf_burst_next    (wrb_wrf_burst_next),
      .wrb_wrf_burst_done    (wrb_wrf_burst_done),
      .wdp_port_wr_done      (wdp_port_wr_done)
  );

  bfy_port_stream u_stream (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wrf_str_line_valid  (wrf_str_line_valid),
      .wrf_str_line_addr   (wrf_str_line_addr),
      .wrf_str_line_idx    (wrf_str_line_idx),
      .str_wrf_line_take   (str_wrf_line_take),
      .rdf_str_line_valid  (rdf_str_line_valid),
      .rdf_str_line_addr   (rdf_str_line_addr),
      .str_rdf_line_take   (str_rdf_line_take),
      .rdb_str_line_free   (rdb_str_line_free),
      .rdb_str_line_idx    (rdb_str_line_idx),
      .str_rdb_line_reserve(str_rdb_line_reserve),
      .str_map_valid       (str_map_valid),
      .str_map_write       (str_map_write),
      .str_map_line_addr   (str_map_line_addr),
      .str_map_buf_idx     (str_map_buf_idx),
      .map_str_ready       (map_str_ready)
  );

  bfy_addr_map u_addr_map (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_part_mask       (cfg_part_mask),
      .map_front_limit     (map_front_limit),
      .map_front_none      (map_front_none),
      .str_map_valid       (str_map_valid),
      .str_map_write       (str_map_write),
      .str_map_line_addr   (str_map_line_addr),
      .str_map_buf_idx     (str_map_buf_idx),
      .map_str_ready       (map_str_ready),
      .port_sched_acc_valid(port_sched_acc_valid),
      .port_sched_acc      (port_sched_acc),
      .sched_port_acc_ready(sched_port_acc_ready)
  );

  // idle once every accepted access has finished its DRAM part
  assign port_regs_idle = !wrf_port_data_pending && wrf_port_line_idle && rdf_port_split_idle
      && rdb_port_fill_idle;

endmodule
