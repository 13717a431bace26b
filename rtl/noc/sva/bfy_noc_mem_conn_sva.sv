// Checker for bfy_noc_mem_conn

module bfy_noc_mem_conn_sva
  import bfy_noc_pkg::*;
#(
    localparam int unsigned BUF_COUNT_W = $clog2(NOC_DST_DEPTH + 1),
    localparam int unsigned B_COUNT_W = $clog2(NOC_SRC_DEPTH + 1),
    localparam int unsigned RD_OUT_W = $clog2(NOC_RD_OUTSTANDING + 1),
    localparam int unsigned WR_OUT_W = $clog2(NOC_WR_OUTSTANDING + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ej_conn_ar_write,
    input logic                                   ej_conn_aw_write,
    input logic                                   ej_conn_w_write,
    input bfy_noc_payload_t                       ej_conn_payload,
    input logic             [       NOC_ID_W-1:0] ni_mem_awid,
    input logic             [NOC_CTRL_ADDR_W-1:0] ni_mem_awaddr,
    input logic             [      NOC_LEN_W-1:0] ni_mem_awlen,
    input logic             [     NOC_SIZE_W-1:0] ni_mem_awsize,
    input logic             [    NOC_BURST_W-1:0] ni_mem_awburst,
    input logic                                   ni_mem_awlock,
    input logic             [    NOC_CACHE_W-1:0] ni_mem_awcache,
    input logic             [     NOC_PROT_W-1:0] ni_mem_awprot,
    input logic             [      NOC_QOS_W-1:0] ni_mem_awqos,
    input logic                                   ni_mem_awvalid,
    input logic                                   mem_ni_awready,
    input logic             [     NOC_DATA_W-1:0] ni_mem_wdata,
    input logic             [     NOC_STRB_W-1:0] ni_mem_wstrb,
    input logic                                   ni_mem_wlast,
    input logic                                   ni_mem_wvalid,
    input logic                                   mem_ni_wready,
    input logic             [       NOC_ID_W-1:0] mem_ni_bid,
    input logic             [     NOC_RESP_W-1:0] mem_ni_bresp,
    input logic                                   mem_ni_bvalid,
    input logic                                   ni_mem_bready,
    input logic             [       NOC_ID_W-1:0] ni_mem_arid,
    input logic             [NOC_CTRL_ADDR_W-1:0] ni_mem_araddr,
    input logic             [      NOC_LEN_W-1:0] ni_mem_arlen,
    input logic             [     NOC_SIZE_W-1:0] ni_mem_arsize,
    input logic             [    NOC_BURST_W-1:0] ni_mem_arburst,
    input logic                                   ni_mem_arlock,
    input logic             [    NOC_CACHE_W-1:0] ni_mem_arcache,
    input logic             [     NOC_PROT_W-1:0] ni_mem_arprot,
    input logic             [      NOC_QOS_W-1:0] ni_mem_arqos,
    input logic                                   ni_mem_arvalid,
    input logic                                   mem_ni_arready,
    input logic             [       NOC_ID_W-1:0] mem_ni_rid,
    input logic             [     NOC_DATA_W-1:0] mem_ni_rdata,
    input logic             [     NOC_RESP_W-1:0] mem_ni_rresp,
    input logic                                   mem_ni_rlast,
    input logic                                   mem_ni_rvalid,
    input logic                                   ni_mem_rready,
    input logic             [   NOC_RSP_SUBS-1:0] conn_inj_head_valid,
    input logic             [   NOC_RSP_SUBS-1:0] inj_conn_head_pop,
    input logic             [   NOC_REQ_SUBS-1:0] conn_inj_free,
    input logic             [    BUF_COUNT_W-1:0] ar_count,
    input logic             [    BUF_COUNT_W-1:0] aw_count,
    input logic             [    BUF_COUNT_W-1:0] w_count,
    input logic             [      B_COUNT_W-1:0] b_count,
    input bfy_noc_wdata_t                         w_head,
    input logic             [       RD_OUT_W-1:0] rd_out_q,
    input logic             [       WR_OUT_W-1:0] wr_out_q
);

  // Simulation starts from random state, and the first edge can come before
  // the reset, so checks wait for the reset. Only this flag has an initial
  // value.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  localparam int unsigned PAIR_DEPTH = 2 * NOC_WR_OUTSTANDING;
  localparam int unsigned PAIR_PTR_W = $clog2(PAIR_DEPTH);
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);
  localparam int unsigned BURST_BEAT_W = NOC_LEN_W + 1;
  localparam logic [BURST_BEAT_W-1:0] BURST_BEATS_MAX = {1'b1, {NOC_LEN_W{1'b0}}};

  logic w_take;
  logic b_take;
  logic r_take;
  logic w_free;

  // Only the burst length of an arriving AW is read.
  /* verilator lint_off UNUSEDSIGNAL */
  bfy_noc_addr_t aw_written;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_take = ni_mem_wvalid && mem_ni_wready;
  assign b_take = mem_ni_bvalid && ni_mem_bready;
  assign r_take = mem_ni_rvalid && ni_mem_rready;
  assign w_free = conn_inj_free[SUB_W];
  assign aw_written = addr_of_payload(ej_conn_payload);

  // beats of the head flit and of the current burst, counted from handshakes
  logic [NOC_BEAT_CNT_W-1:0] flit_beat_q;
  logic [  BURST_BEAT_W-1:0] burst_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_beat_q  <= '0;
      burst_beat_q <= '0;
    end else if (w_take) begin
      flit_beat_q  <= w_free ? '0 : flit_beat_q + 1'b1;
      burst_beat_q <= ni_mem_wlast ? '0 : burst_beat_q + 1'b1;
    end
  end

  // AW lengths in arrival order, paired with completed W bursts
  logic [PAIR_DEPTH-1:0][NOC_LEN_W-1:0] aw_len_q;
  logic [PAIR_DEPTH-1:0][NOC_LEN_W-1:0] w_len_q;
  logic [PAIR_PTR_W-1:0] aw_wr_q;
  logic [PAIR_PTR_W-1:0] aw_rd_q;
  logic [PAIR_PTR_W-1:0] w_wr_q;
  logic [PAIR_PTR_W-1:0] w_rd_q;
  logic [PAIR_COUNT_W-1:0] aw_pending_q;
  logic [PAIR_COUNT_W-1:0] w_pending_q;
  logic burst_done;
  logic pair;

  assign burst_done = w_take && ni_mem_wlast;
  assign pair = (aw_pending_q != '0) && (w_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr_q      <= '0;
      aw_rd_q      <= '0;
      w_wr_q       <= '0;
      w_rd_q       <= '0;
      aw_pending_q <= '0;
      w_pending_q  <= '0;
    end else begin
      if (ej_conn_aw_write) begin
        aw_len_q[aw_wr_q] <= aw_written.len;
        aw_wr_q <= aw_wr_q + 1'b1;
      end
      if (burst_done) begin
        w_len_q[w_wr_q] <= burst_beat_q[NOC_LEN_W-1:0];
        w_wr_q <= w_wr_q + 1'b1;
      end
      if (pair) begin
        aw_rd_q <= aw_rd_q + 1'b1;
        w_rd_q  <= w_rd_q + 1'b1;
      end
      aw_pending_q <= aw_pending_q + PAIR_COUNT_W'(ej_conn_aw_write) - PAIR_COUNT_W'(pair);
      w_pending_q  <= w_pending_q + PAIR_COUNT_W'(burst_done) - PAIR_COUNT_W'(pair);
    end
  end

  // master holds VALID and payload until READY
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_mem_awvalid && !mem_ni_awready |=> ni_mem_awvalid
      && $stable(
      {ni_mem_awid, ni_mem_awaddr, ni_mem_awlen, ni_mem_awsize, ni_mem_awburst,
                  ni_mem_awlock, ni_mem_awcache, ni_mem_awprot, ni_mem_awqos}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_mem_arvalid && !mem_ni_arready |=> ni_mem_arvalid
      && $stable(
      {ni_mem_arid, ni_mem_araddr, ni_mem_arlen, ni_mem_arsize, ni_mem_arburst,
                  ni_mem_arlock, ni_mem_arcache, ni_mem_arprot, ni_mem_arqos}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_mem_wvalid && !mem_ni_wready |=> ni_mem_wvalid
      && $stable(
      {ni_mem_wdata, ni_mem_wstrb, ni_mem_wlast}
  ));

  // controller holds VALID and payload until READY
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      mem_ni_bvalid && !ni_mem_bready |=> mem_ni_bvalid && $stable(
      {mem_ni_bid, mem_ni_bresp}
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      mem_ni_rvalid && !ni_mem_rready |=> mem_ni_rvalid
      && $stable(
      {mem_ni_rid, mem_ni_rdata, mem_ni_rresp, mem_ni_rlast}
  ));

  // nothing valid or ready in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!armed_q)
      !rst_n |-> !ni_mem_awvalid && !ni_mem_wvalid && !ni_mem_arvalid
      && !ni_mem_bready && !ni_mem_rready);

  // destination buffers never overflow
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_conn_ar_write |-> ar_count < BUF_COUNT_W'(NOC_DST_DEPTH));

  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_conn_aw_write |-> aw_count < BUF_COUNT_W'(NOC_DST_DEPTH));

  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_conn_w_write |-> w_count < BUF_COUNT_W'(NOC_DST_DEPTH));

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $onehot0(
      {ej_conn_ar_write, ej_conn_aw_write, ej_conn_w_write}
  ));

  // B queue never overflows
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      b_take |-> b_count < B_COUNT_W'(NOC_SRC_DEPTH));

  // inject unit pops only heads
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      (inj_conn_head_pop & ~conn_inj_head_valid) == '0);

  // W beats of a flit in order, WLAST only at the flit's burst end
  a_w_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_mem_wvalid |-> ni_mem_wdata == w_head.beat[flit_beat_q].data
      && ni_mem_wstrb == w_head.beat[flit_beat_q].strb);

  a_w_flit_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      w_take |-> w_free == (flit_beat_q == w_head.count));

  a_wlast_flit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_mem_wvalid |-> ni_mem_wlast == (w_head.last && (flit_beat_q == w_head.count)));

  a_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      w_take |-> burst_beat_q < BURST_BEATS_MAX);

  a_wlast_burst_end :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      pair |-> aw_len_q[aw_rd_q] == w_len_q[w_rd_q]);

  a_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      aw_pending_q < PAIR_COUNT_W'(PAIR_DEPTH) && w_pending_q < PAIR_COUNT_W'(PAIR_DEPTH));

  // responses only for issued bursts
  a_r_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) r_take |-> rd_out_q != '0);

  a_b_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) b_take |-> wr_out_q != '0);

  a_rd_out_range :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rd_out_q <= RD_OUT_W'(NOC_RD_OUTSTANDING));

  a_wr_out_range :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      wr_out_q <= WR_OUT_W'(NOC_WR_OUTSTANDING));

endmodule

bind bfy_noc_mem_conn bfy_noc_mem_conn_sva u_bfy_noc_mem_conn_sva (.*);
