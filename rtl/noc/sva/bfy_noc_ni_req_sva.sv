// Checker for bfy_noc_ni_req

module bfy_noc_ni_req_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NX,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      NOC_ID_W-1:0] req_ni_awid,
    input logic [    NOC_ADDR_W-1:0] req_ni_awaddr,
    input logic [     NOC_LEN_W-1:0] req_ni_awlen,
    input logic [    NOC_SIZE_W-1:0] req_ni_awsize,
    input logic [   NOC_BURST_W-1:0] req_ni_awburst,
    input logic                      req_ni_awlock,
    input logic [   NOC_CACHE_W-1:0] req_ni_awcache,
    input logic [    NOC_PROT_W-1:0] req_ni_awprot,
    input logic [     NOC_QOS_W-1:0] req_ni_awqos,
    input logic                      req_ni_awvalid,
    input logic                      ni_req_awready,
    input logic [    NOC_DATA_W-1:0] req_ni_wdata,
    input logic [    NOC_STRB_W-1:0] req_ni_wstrb,
    input logic                      req_ni_wlast,
    input logic                      req_ni_wvalid,
    input logic                      ni_req_wready,
    input logic [      NOC_ID_W-1:0] ni_req_bid,
    input logic [    NOC_RESP_W-1:0] ni_req_bresp,
    input logic                      ni_req_bvalid,
    input logic                      req_ni_bready,
    input logic [      NOC_ID_W-1:0] req_ni_arid,
    input logic [    NOC_ADDR_W-1:0] req_ni_araddr,
    input logic [     NOC_LEN_W-1:0] req_ni_arlen,
    input logic [    NOC_SIZE_W-1:0] req_ni_arsize,
    input logic [   NOC_BURST_W-1:0] req_ni_arburst,
    input logic                      req_ni_arlock,
    input logic [   NOC_CACHE_W-1:0] req_ni_arcache,
    input logic [    NOC_PROT_W-1:0] req_ni_arprot,
    input logic [     NOC_QOS_W-1:0] req_ni_arqos,
    input logic                      req_ni_arvalid,
    input logic                      ni_req_arready,
    input logic [      NOC_ID_W-1:0] ni_req_rid,
    input logic [    NOC_DATA_W-1:0] ni_req_rdata,
    input logic [    NOC_RESP_W-1:0] ni_req_rresp,
    input logic                      ni_req_rlast,
    input logic                      ni_req_rvalid,
    input logic                      req_ni_rready,
    input logic                      regs_ni_run,
    input logic [NOC_CHAN_POS_W-1:0] regs_ni_chan_pos,
    input logic                      ar_take,
    input logic [        CONN_W-1:0] ar_take_chan,
    input logic                      aw_take,
    input logic [        CONN_W-1:0] aw_take_chan,
    input logic                      ej_ni_write_valid,
    input logic [    NOC_PEER_W-1:0] ej_ni_write_peer,
    input logic                      ni_regs_idle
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

  localparam int unsigned NUM_ID = 2 ** NOC_ID_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LEN_DEPTH = NOC_RD_OUTSTANDING;
  localparam int unsigned LEN_PTR_W = $clog2(LEN_DEPTH);

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  logic [CONN_W-1:0] ar_chan;
  logic [CONN_W-1:0] aw_chan;

  // reference state, kept from the AXI handshakes alone
  logic [COUNT_W-1:0] rd_count_q;
  logic [COUNT_W-1:0] wr_count_q;
  logic [COUNT_W-1:0] w_open_q;
  logic [COUNT_W-1:0] b_due_q;
  logic [NUM_ID-1:0][COUNT_W-1:0] rd_id_count_q;
  logic [NUM_ID-1:0][CONN_W-1:0] rd_id_chan_q;
  logic [NUM_ID-1:0][COUNT_W-1:0] wr_id_count_q;
  logic [NUM_ID-1:0][CONN_W-1:0] wr_id_chan_q;
  logic [NUM_ID-1:0][LEN_DEPTH-1:0][NOC_LEN_W-1:0] rd_len_q;
  logic [NUM_ID-1:0][LEN_PTR_W-1:0] rd_len_head_q;
  logic [NUM_ID-1:0][LEN_PTR_W-1:0] rd_len_tail_q;
  logic [NUM_ID-1:0][NOC_LEN_W-1:0] rd_beat_q;
  logic r_last_due;

  assign aw_hs = req_ni_awvalid && ni_req_awready;
  assign w_hs = req_ni_wvalid && ni_req_wready;
  assign b_hs = ni_req_bvalid && req_ni_bready;
  assign ar_hs = req_ni_arvalid && ni_req_arready;
  assign r_hs = ni_req_rvalid && req_ni_rready;

  // Keep only the low CONN_W bits of the channel field, as the NI does. A mesh
  // of two columns takes channel numbers 2 and 3 to channels 0 and 1.
  assign ar_chan = CONN_W'(req_ni_araddr >> regs_ni_chan_pos);
  assign aw_chan = CONN_W'(req_ni_awaddr >> regs_ni_chan_pos);

  assign r_last_due = rd_beat_q[ni_req_rid] == rd_len_q[ni_req_rid][rd_len_head_q[ni_req_rid]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q    <= '0;
      wr_count_q    <= '0;
      w_open_q      <= '0;
      b_due_q       <= '0;
      rd_id_count_q <= '0;
      rd_id_chan_q  <= '0;
      wr_id_count_q <= '0;
      wr_id_chan_q  <= '0;
      rd_len_head_q <= '0;
      rd_len_tail_q <= '0;
      rd_beat_q     <= '0;
    end else begin
      rd_count_q <= rd_count_q + COUNT_W'(ar_hs) - COUNT_W'(r_hs && ni_req_rlast);
      wr_count_q <= wr_count_q + COUNT_W'(aw_hs) - COUNT_W'(b_hs);
      w_open_q   <= w_open_q + COUNT_W'(aw_hs) - COUNT_W'(w_hs && req_ni_wlast);
      b_due_q    <= b_due_q + COUNT_W'(w_hs && req_ni_wlast) - COUNT_W'(b_hs);
      if (ar_hs) begin
        rd_id_chan_q[req_ni_arid] <= ar_chan;
        rd_len_q[req_ni_arid][rd_len_tail_q[req_ni_arid]] <= req_ni_arlen;
        rd_len_tail_q[req_ni_arid] <= rd_len_tail_q[req_ni_arid] + 1'b1;
      end
      if (aw_hs) begin
        wr_id_chan_q[req_ni_awid] <= aw_chan;
      end
      if (r_hs) begin
        rd_beat_q[ni_req_rid] <= ni_req_rlast ? '0 : rd_beat_q[ni_req_rid] + 1'b1;
        if (ni_req_rlast) begin
          rd_len_head_q[ni_req_rid] <= rd_len_head_q[ni_req_rid] + 1'b1;
        end
      end
      for (int unsigned id = 0; id < NUM_ID; id++) begin
        rd_id_count_q[id] <= rd_id_count_q[id]
            + COUNT_W'(ar_hs && (req_ni_arid == NOC_ID_W'(id)))
            - COUNT_W'(r_hs && ni_req_rlast && (ni_req_rid == NOC_ID_W'(id)));
        wr_id_count_q[id] <= wr_id_count_q[id]
            + COUNT_W'(aw_hs && (req_ni_awid == NOC_ID_W'(id)))
            - COUNT_W'(b_hs && (ni_req_bid == NOC_ID_W'(id)));
      end
    end
  end

  // master holds VALID and payload until READY
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      req_ni_awvalid && !ni_req_awready |=> req_ni_awvalid && $stable(
      {req_ni_awid, req_ni_awaddr, req_ni_awlen, req_ni_awsize, req_ni_awburst,
       req_ni_awlock, req_ni_awcache, req_ni_awprot, req_ni_awqos}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      req_ni_wvalid && !ni_req_wready |=> req_ni_wvalid && $stable(
      {req_ni_wdata, req_ni_wstrb, req_ni_wlast}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      req_ni_arvalid && !ni_req_arready |=> req_ni_arvalid && $stable(
      {req_ni_arid, req_ni_araddr, req_ni_arlen, req_ni_arsize, req_ni_arburst,
       req_ni_arlock, req_ni_arcache, req_ni_arprot, req_ni_arqos}
  ));

  // NI holds VALID and payload until READY
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_req_rvalid && !req_ni_rready |=> ni_req_rvalid && $stable(
      {ni_req_rid, ni_req_rdata, ni_req_rresp, ni_req_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_req_bvalid && !req_ni_bready |=> ni_req_bvalid && $stable(
      {ni_req_bid, ni_req_bresp}
  ));

  // nothing offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!armed_q)
      !rst_n |-> !ni_req_awready && !ni_req_wready && !ni_req_arready
      && !ni_req_rvalid && !ni_req_bvalid);

  // outstanding bursts within the limits
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rd_count_q <= COUNT_W'(NOC_RD_OUTSTANDING));

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      wr_count_q <= COUNT_W'(NOC_WR_OUTSTANDING));

  // same-ID rule at acceptance
  a_ar_same_id :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ar_hs |-> (rd_id_count_q[req_ni_arid] == '0) || (rd_id_chan_q[req_ni_arid] == ar_chan));

  a_aw_same_id :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      aw_hs |-> (wr_id_count_q[req_ni_awid] == '0) || (wr_id_chan_q[req_ni_awid] == aw_chan));

  // decoded channel of an accepted request
  a_ar_chan :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ar_take |-> ar_hs && (ar_take_chan == ar_chan));

  a_aw_chan :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      aw_take |-> aw_hs && (aw_take_chan == aw_chan));

  // W only for an accepted AW, B only after its W
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) w_hs |-> w_open_q != '0);

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) ni_req_bvalid |-> b_due_q != '0);

  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_req_bvalid |-> wr_id_count_q[ni_req_bid] != '0);

  // R beats of a burst in order, RLAST at the end
  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_req_rvalid |-> rd_id_count_q[ni_req_rid] != '0);

  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_req_rvalid |-> ni_req_rlast == r_last_due);

  // stop rule
  a_stop_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !regs_ni_run |-> !ni_req_awready);

  a_stop_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !regs_ni_run && ni_req_arready |-> w_open_q != '0);

  // idle only with nothing outstanding
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ni_regs_idle |-> (rd_count_q == '0) && (wr_count_q == '0) && (w_open_q == '0));

  // eject writes name a channel of this NI
  a_write_peer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ej_ni_write_valid |-> ej_ni_write_peer < NOC_PEER_W'(CONN_P));

endmodule

bind bfy_noc_ni_req bfy_noc_ni_req_sva #(.CONN_P(CONN_P)) u_bfy_noc_ni_req_sva (.*);
