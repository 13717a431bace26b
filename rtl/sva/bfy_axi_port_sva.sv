// Checker for bfy_axi_port

module bfy_axi_port_sva
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W = AXI_ID_W_DEFAULT
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [   AXI_ID_W-1:0] s_axi_awid,
    input logic        [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic        [  AXI_LEN_W-1:0] s_axi_awlen,
    input logic        [ AXI_SIZE_W-1:0] s_axi_awsize,
    input logic        [AXI_BURST_W-1:0] s_axi_awburst,
    input logic                          s_axi_awlock,
    input logic        [            3:0] s_axi_awcache,
    input logic        [            2:0] s_axi_awprot,
    input logic        [            3:0] s_axi_awqos,
    input logic                          s_axi_awvalid,
    input logic                          s_axi_awready,
    input logic        [ AXI_DATA_W-1:0] s_axi_wdata,
    input logic        [ AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                          s_axi_wlast,
    input logic                          s_axi_wvalid,
    input logic                          s_axi_wready,
    input logic        [   AXI_ID_W-1:0] s_axi_bid,
    input logic        [ AXI_RESP_W-1:0] s_axi_bresp,
    input logic                          s_axi_bvalid,
    input logic                          s_axi_bready,
    input logic        [   AXI_ID_W-1:0] s_axi_arid,
    input logic        [ AXI_ADDR_W-1:0] s_axi_araddr,
    input logic        [  AXI_LEN_W-1:0] s_axi_arlen,
    input logic        [ AXI_SIZE_W-1:0] s_axi_arsize,
    input logic        [AXI_BURST_W-1:0] s_axi_arburst,
    input logic                          s_axi_arlock,
    input logic        [            3:0] s_axi_arcache,
    input logic        [            2:0] s_axi_arprot,
    input logic        [            3:0] s_axi_arqos,
    input logic                          s_axi_arvalid,
    input logic                          s_axi_arready,
    input logic        [   AXI_ID_W-1:0] s_axi_rid,
    input logic        [ AXI_DATA_W-1:0] s_axi_rdata,
    input logic        [ AXI_RESP_W-1:0] s_axi_rresp,
    input logic                          s_axi_rlast,
    input logic                          s_axi_rvalid,
    input logic                          s_axi_rready,
    input logic                          regs_port_open,
    input logic                          regs_port_drain,
    input logic                          port_sched_acc_valid,
    input bfy_access_t                   port_sched_acc,
    input logic                          sched_port_acc_ready,
    input logic                          wdp_port_line_read,
    input logic                          wdp_port_wr_done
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

  localparam int unsigned RD_DEPTH = PORT_RD_OUTSTANDING;
  localparam int unsigned WR_DEPTH = PORT_WR_OUTSTANDING;
  localparam int unsigned SLOT_W = $clog2(RD_DEPTH);
  localparam int unsigned COUNT_W = 8;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic write_handoff;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign b_take = s_axi_bvalid && s_axi_bready;
  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign r_take = s_axi_rvalid && s_axi_rready;
  assign write_handoff = port_sched_acc_valid && sched_port_acc_ready && port_sched_acc.write;

  // reference queues of burst lengths and IDs, in request order
  logic [RD_DEPTH-1:0][AXI_LEN_W-1:0] ar_len_q;
  logic [RD_DEPTH-1:0][AXI_ID_W-1:0] ar_id_q;
  logic [WR_DEPTH-1:0][AXI_LEN_W-1:0] aw_len_q;
  logic [WR_DEPTH-1:0][AXI_ID_W-1:0] aw_id_q;
  logic [SLOT_W-1:0] ar_head_q;
  logic [SLOT_W-1:0] ar_tail_q;
  logic [SLOT_W-1:0] aw_head_q;
  logic [SLOT_W-1:0] aw_tail_q;
  logic [SLOT_W-1:0] w_head_q;
  logic [COUNT_W-1:0] rd_count_q;
  logic [COUNT_W-1:0] wr_count_q;
  logic [COUNT_W-1:0] w_pending_q;
  logic [COUNT_W-1:0] b_pending_q;
  logic [AXI_LEN_W-1:0] r_beat_q;
  logic [AXI_LEN_W-1:0] w_beat_q;
  logic [COUNT_W-1:0] unread_q;
  logic [COUNT_W-1:0] unsent_q;
  logic w_last_beat;

  // burst end by length, as the port counts it
  assign w_last_beat = w_beat_q == aw_len_q[w_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_head_q   <= '0;
      ar_tail_q   <= '0;
      aw_head_q   <= '0;
      aw_tail_q   <= '0;
      w_head_q    <= '0;
      rd_count_q  <= '0;
      wr_count_q  <= '0;
      w_pending_q <= '0;
      b_pending_q <= '0;
      r_beat_q    <= '0;
      w_beat_q    <= '0;
      unread_q    <= '0;
      unsent_q    <= '0;
    end else begin
      if (ar_take) begin
        ar_len_q[ar_tail_q] <= s_axi_arlen;
        ar_id_q[ar_tail_q]  <= s_axi_arid;
        ar_tail_q           <= ar_tail_q + 1'b1;
      end
      if (aw_take) begin
        aw_len_q[aw_tail_q] <= s_axi_awlen;
        aw_id_q[aw_tail_q]  <= s_axi_awid;
        aw_tail_q           <= aw_tail_q + 1'b1;
      end
      if (r_take) begin
        r_beat_q <= s_axi_rlast ? '0 : r_beat_q + 1'b1;
        if (s_axi_rlast) begin
          ar_head_q <= ar_head_q + 1'b1;
        end
      end
      if (w_take) begin
        w_beat_q <= w_last_beat ? '0 : w_beat_q + 1'b1;
        if (w_last_beat) begin
          w_head_q <= w_head_q + 1'b1;
        end
      end
      if (b_take) begin
        aw_head_q <= aw_head_q + 1'b1;
      end
      rd_count_q <= rd_count_q + COUNT_W'(ar_take) - COUNT_W'(r_take && s_axi_rlast);
      wr_count_q <= wr_count_q + COUNT_W'(aw_take) - COUNT_W'(b_take);
      w_pending_q <= w_pending_q + COUNT_W'(aw_take) - COUNT_W'(w_take && w_last_beat);
      b_pending_q <= b_pending_q + COUNT_W'(w_take && w_last_beat) - COUNT_W'(b_take);
      unread_q <= unread_q + COUNT_W'(write_handoff) - COUNT_W'(wdp_port_line_read);
      unsent_q <= unsent_q + COUNT_W'(wdp_port_line_read) - COUNT_W'(wdp_port_wr_done);
    end
  end

  // master holds VALID and payload until READY
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
                  s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst,
                  s_axi_arlock, s_axi_arcache, s_axi_arprot, s_axi_arqos}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
      && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  // The port ends a write burst by its length and ignores WLAST, so a
  // misplaced WLAST is reported as the master's fault without ending the run.
  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      w_take |-> s_axi_wlast == w_last_beat)
  else $warning("AXI master: WLAST does not mark the last beat of its burst");

  // port holds VALID and payload until READY
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // responses follow requests in order
  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) s_axi_rvalid |-> rd_count_q != '0);

  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_rvalid |-> s_axi_rlast == (r_beat_q == ar_len_q[ar_head_q]));

  a_rid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_rvalid |-> s_axi_rid == ar_id_q[ar_head_q]);

  a_b_has_data :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) s_axi_bvalid |-> b_pending_q != '0);

  a_bid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      s_axi_bvalid |-> s_axi_bid == aw_id_q[aw_head_q]);

  // outstanding bursts stay within the port limits
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) rd_count_q <= COUNT_W'(RD_DEPTH));

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) wr_count_q <= COUNT_W'(WR_DEPTH));

  // nothing is accepted while closed, and a drain closes AW
  a_closed :
  assert property (@(posedge clk) disable iff (!armed_q)
      !rst_n || !regs_port_open |-> !s_axi_awready && !s_axi_arready && !s_axi_wready);

  a_drain_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) regs_port_drain |-> !s_axi_awready);

  a_drain_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      regs_port_drain && s_axi_arready |-> w_pending_q != '0);

  // scheduler side holds its access, and every write line is read once and then sent
  a_acc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      port_sched_acc_valid && !sched_port_acc_ready |=> port_sched_acc_valid
      && $stable(
      port_sched_acc
  ));

  a_read_after_handoff :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) wdp_port_line_read |-> unread_q != '0);

  a_done_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) wdp_port_wr_done |-> unsent_q != '0);

endmodule

bind bfy_axi_port bfy_axi_port_sva #(.AXI_ID_W(AXI_ID_W)) u_bfy_axi_port_sva (.*);
