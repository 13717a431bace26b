// Memory NI master of one connection

// A credit reserves every destination buffer entry, so the buffers never
// refuse a write and their space flags are left open.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wempty-output-connection"
// verilog_format: on
module bfy_noc_mem_conn
  import bfy_noc_pkg::*;
#(
    localparam int unsigned ADDR_W   = $bits(bfy_noc_addr_t),
    localparam int unsigned WDATA_W  = $bits(bfy_noc_wdata_t),
    localparam int unsigned BRESP_W  = $bits(bfy_noc_bresp_t),
    localparam int unsigned RD_OUT_W = $clog2(NOC_RD_OUTSTANDING + 1),
    localparam int unsigned WR_OUT_W = $clog2(NOC_WR_OUTSTANDING + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // destination buffer writes from the eject unit
    input  logic                                   ej_conn_ar_write,
    input  logic                                   ej_conn_aw_write,
    input  logic                                   ej_conn_w_write,
    input  bfy_noc_payload_t                       ej_conn_payload,
    // AXI4 master
    output logic             [       NOC_ID_W-1:0] ni_mem_awid,
    output logic             [NOC_CTRL_ADDR_W-1:0] ni_mem_awaddr,
    output logic             [      NOC_LEN_W-1:0] ni_mem_awlen,
    output logic             [     NOC_SIZE_W-1:0] ni_mem_awsize,
    output logic             [    NOC_BURST_W-1:0] ni_mem_awburst,
    output logic                                   ni_mem_awlock,
    output logic             [    NOC_CACHE_W-1:0] ni_mem_awcache,
    output logic             [     NOC_PROT_W-1:0] ni_mem_awprot,
    output logic             [      NOC_QOS_W-1:0] ni_mem_awqos,
    output logic                                   ni_mem_awvalid,
    input  logic                                   mem_ni_awready,
    output logic             [     NOC_DATA_W-1:0] ni_mem_wdata,
    output logic             [     NOC_STRB_W-1:0] ni_mem_wstrb,
    output logic                                   ni_mem_wlast,
    output logic                                   ni_mem_wvalid,
    input  logic                                   mem_ni_wready,
    input  logic             [       NOC_ID_W-1:0] mem_ni_bid,
    input  logic             [     NOC_RESP_W-1:0] mem_ni_bresp,
    input  logic                                   mem_ni_bvalid,
    output logic                                   ni_mem_bready,
    output logic             [       NOC_ID_W-1:0] ni_mem_arid,
    output logic             [NOC_CTRL_ADDR_W-1:0] ni_mem_araddr,
    output logic             [      NOC_LEN_W-1:0] ni_mem_arlen,
    output logic             [     NOC_SIZE_W-1:0] ni_mem_arsize,
    output logic             [    NOC_BURST_W-1:0] ni_mem_arburst,
    output logic                                   ni_mem_arlock,
    output logic             [    NOC_CACHE_W-1:0] ni_mem_arcache,
    output logic             [     NOC_PROT_W-1:0] ni_mem_arprot,
    output logic             [      NOC_QOS_W-1:0] ni_mem_arqos,
    output logic                                   ni_mem_arvalid,
    input  logic                                   mem_ni_arready,
    input  logic             [       NOC_ID_W-1:0] mem_ni_rid,
    input  logic             [     NOC_DATA_W-1:0] mem_ni_rdata,
    input  logic             [     NOC_RESP_W-1:0] mem_ni_rresp,
    input  logic                                   mem_ni_rlast,
    input  logic                                   mem_ni_rvalid,
    output logic                                   ni_mem_rready,
    // source queue heads and pops, indexed by response sub-channel
    output logic             [   NOC_RSP_SUBS-1:0] conn_inj_head_valid,
    output bfy_noc_payload_t [   NOC_RSP_SUBS-1:0] conn_inj_head_payload,
    input  logic             [   NOC_RSP_SUBS-1:0] inj_conn_head_pop,
    // destination buffer entries freed, indexed by request sub-channel
    output logic             [   NOC_REQ_SUBS-1:0] conn_inj_free,
    output logic                                   conn_ni_idle
);

  localparam int unsigned BUF_COUNT_W = $clog2(NOC_DST_DEPTH + 1);
  localparam int unsigned B_COUNT_W = $clog2(NOC_SRC_DEPTH + 1);

  logic [NOC_BEAT_CNT_W-1:0] w_beat_q;
  logic [RD_OUT_W-1:0] rd_out_q;
  logic [WR_OUT_W-1:0] wr_out_q;
  logic live_q;

  bfy_noc_addr_t ar_head;
  bfy_noc_addr_t aw_head;
  bfy_noc_wdata_t w_head;
  bfy_noc_wbeat_t w_beat;
  bfy_noc_bresp_t b_tail;
  bfy_noc_bresp_t b_head;
  bfy_noc_rdata_t r_head;
  logic [BUF_COUNT_W-1:0] ar_count;
  logic [BUF_COUNT_W-1:0] aw_count;
  logic [BUF_COUNT_W-1:0] w_count;
  logic [B_COUNT_W-1:0] b_count;
  logic ar_take;
  logic aw_take;
  logic w_take;
  logic w_flit_end;
  logic w_flit_done;
  logic b_take;
  logic b_space;
  logic r_take;
  logic rd_done;
  logic rpack_empty;

  // AR destination buffer
  bfy_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(NOC_DST_DEPTH)
  ) u_ar_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ej_conn_ar_write),
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .wr_data (addr_of_payload(ej_conn_payload)),
      .rd_valid(ni_mem_arvalid),
      .rd_ready(mem_ni_arready),
      .rd_data (ar_head),
      .count   (ar_count)
  );

  assign ar_take = ni_mem_arvalid && mem_ni_arready;

  // drive AR from the buffer head
  assign ni_mem_arid = ar_head.id;
  assign ni_mem_araddr = ar_head.addr;
  assign ni_mem_arlen = ar_head.len;
  assign ni_mem_arsize = ar_head.size;
  assign ni_mem_arburst = ar_head.burst;
  assign ni_mem_arlock = ar_head.lock;
  assign ni_mem_arcache = ar_head.cache;
  assign ni_mem_arprot = ar_head.prot;
  assign ni_mem_arqos = ar_head.qos;

  // AW destination buffer
  bfy_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(NOC_DST_DEPTH)
  ) u_aw_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ej_conn_aw_write),
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .wr_data (addr_of_payload(ej_conn_payload)),
      .rd_valid(ni_mem_awvalid),
      .rd_ready(mem_ni_awready),
      .rd_data (aw_head),
      .count   (aw_count)
  );

  assign aw_take = ni_mem_awvalid && mem_ni_awready;

  // drive AW from the buffer head
  assign ni_mem_awid = aw_head.id;
  assign ni_mem_awaddr = aw_head.addr;
  assign ni_mem_awlen = aw_head.len;
  assign ni_mem_awsize = aw_head.size;
  assign ni_mem_awburst = aw_head.burst;
  assign ni_mem_awlock = aw_head.lock;
  assign ni_mem_awcache = aw_head.cache;
  assign ni_mem_awprot = aw_head.prot;
  assign ni_mem_awqos = aw_head.qos;

  // W destination buffer, popped after the flit's last beat
  bfy_fifo #(
      .WIDTH(WDATA_W),
      .DEPTH(NOC_DST_DEPTH)
  ) u_w_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ej_conn_w_write),
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .wr_data (ej_conn_payload[WDATA_W-1:0]),
      .rd_valid(ni_mem_wvalid),
      .rd_ready(w_flit_done),
      .rd_data (w_head),
      .count   (w_count)
  );

  // unpack one beat per cycle
  assign w_beat = w_head.beat[w_beat_q];
  assign w_flit_end = (w_beat_q == w_head.count);
  assign w_take = ni_mem_wvalid && mem_ni_wready;
  assign w_flit_done = w_take && w_flit_end;
  assign ni_mem_wdata = w_beat.data;
  assign ni_mem_wstrb = w_beat.strb;
  assign ni_mem_wlast = w_flit_end && w_head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_flit_end ? '0 : w_beat_q + 1'b1;
    end
  end

  // B source queue
  assign b_tail.id   = mem_ni_bid;
  assign b_tail.resp = mem_ni_bresp;

  bfy_fifo #(
      .WIDTH(BRESP_W),
      .DEPTH(NOC_SRC_DEPTH)
  ) u_b_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(b_take),
      .wr_ready(b_space),
      .wr_data (b_tail),
      .rd_valid(conn_inj_head_valid[SUB_B]),
      .rd_ready(inj_conn_head_pop[SUB_B]),
      .rd_data (b_head),
      .count   (b_count)
  );

  // Open the ready outputs from a flop one cycle after reset, so that the
  // reset net never reaches them as logic.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign ni_mem_bready = live_q && b_space;
  assign b_take = mem_ni_bvalid && ni_mem_bready;

  // R packer and source queue
  bfy_noc_mem_rpack u_rpack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .conn_rpack_open     (live_q),
      .mem_ni_rid          (mem_ni_rid),
      .mem_ni_rdata        (mem_ni_rdata),
      .mem_ni_rresp        (mem_ni_rresp),
      .mem_ni_rlast        (mem_ni_rlast),
      .mem_ni_rvalid       (mem_ni_rvalid),
      .ni_mem_rready       (ni_mem_rready),
      .rpack_inj_head_valid(conn_inj_head_valid[SUB_R]),
      .rpack_inj_head_rdata(r_head),
      .inj_rpack_head_pop  (inj_conn_head_pop[SUB_R]),
      .rpack_conn_empty    (rpack_empty)
  );

  assign r_take = mem_ni_rvalid && ni_mem_rready;
  assign rd_done = r_take && mem_ni_rlast;

  // heads in the flit payload layout
  assign conn_inj_head_payload[SUB_R] = payload_of_rdata(r_head);
  assign conn_inj_head_payload[SUB_B] = payload_of_bresp(b_head);

  // free a buffer entry at its last handshake
  assign conn_inj_free[SUB_AR] = ar_take;
  assign conn_inj_free[SUB_AW] = aw_take;
  assign conn_inj_free[SUB_W] = w_flit_done;

  // count bursts issued and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
    end else begin
      if (ar_take != rd_done) begin
        rd_out_q <= ar_take ? rd_out_q + 1'b1 : rd_out_q - 1'b1;
      end
      if (aw_take != b_take) begin
        wr_out_q <= aw_take ? wr_out_q + 1'b1 : wr_out_q - 1'b1;
      end
    end
  end

  assign conn_ni_idle = (ar_count == '0)
      && (aw_count == '0)
      && (w_count == '0)
      && (b_count == '0)
      && rpack_empty
      && (rd_out_q == '0)
      && (wr_out_q == '0);

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
