// Checker for bfy_noc_mem_rpack

module bfy_noc_mem_rpack_sva
  import bfy_noc_pkg::*;
#(
    localparam int unsigned ENTRIES = NOC_SRC_DEPTH,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          conn_rpack_open,
    input logic           [NOC_ID_W-1:0] mem_ni_rid,
    // R data is checked end to end by the testbench.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_noc_rdata_t                rpack_inj_head_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          mem_ni_rlast,
    input logic                          mem_ni_rvalid,
    input logic                          ni_mem_rready,
    input logic                          rpack_inj_head_valid,
    input logic                          inj_rpack_head_pop,
    input logic                          rpack_conn_empty,
    input logic           [ COUNT_W-1:0] closed_q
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

  localparam int unsigned REF_DEPTH = 4;
  localparam int unsigned REF_PTR_W = $clog2(REF_DEPTH);
  localparam int unsigned REF_COUNT_W = $clog2(REF_DEPTH + 2);

  typedef struct packed {
    logic [NOC_ID_W-1:0]       id;
    logic [NOC_BEAT_CNT_W-1:0] count;
    logic                      last;
  } flit_ref_t;

  // expected flit boundaries, from the R handshakes alone
  flit_ref_t [REF_DEPTH-1:0] ref_q;
  logic [REF_PTR_W-1:0] ref_wr_q;
  logic [REF_PTR_W-1:0] ref_rd_q;
  logic [REF_COUNT_W-1:0] ref_count_q;
  logic [NOC_BEAT_CNT_W-1:0] open_beats_q;
  logic [NOC_ID_W-1:0] open_id_q;
  logic open_q;

  logic r_take;
  logic head_pop;
  logic boundary;
  logic [NOC_BEAT_CNT_W-1:0] slot;
  logic closes;
  flit_ref_t closed_open;
  flit_ref_t closed_new;

  // beats past the count read zero
  logic zero_pad_ok;

  always_comb begin
    zero_pad_ok = 1'b1;
    for (int unsigned beat = 1; beat < NOC_FLIT_BEATS; beat++) begin
      if ((NOC_BEAT_CNT_W'(beat) > rpack_inj_head_rdata.count)
          && (rpack_inj_head_rdata.beat[beat] != '0)) begin
        zero_pad_ok = 1'b0;
      end
    end
  end

  assign r_take = mem_ni_rvalid && ni_mem_rready;
  assign head_pop = inj_rpack_head_pop && rpack_inj_head_valid;
  assign boundary = open_q && (mem_ni_rid != open_id_q);
  assign slot = boundary || !open_q ? '0 : open_beats_q + 1'b1;
  assign closes = mem_ni_rlast || (slot == NOC_BEAT_CNT_W'(NOC_FLIT_BEATS - 1));
  assign closed_open = '{id: open_id_q, count: open_beats_q, last: 1'b0};
  assign closed_new = '{id: mem_ni_rid, count: slot, last: mem_ni_rlast};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_q     <= '0;
      ref_rd_q     <= '0;
      ref_count_q  <= '0;
      open_beats_q <= '0;
      open_id_q    <= '0;
      open_q       <= 1'b0;
    end else begin
      if (r_take) begin
        if (boundary && closes) begin
          ref_q[ref_wr_q] <= closed_open;
          ref_q[ref_wr_q+1'b1] <= closed_new;
          ref_wr_q <= ref_wr_q + 2'd2;
        end else if (boundary) begin
          ref_q[ref_wr_q] <= closed_open;
          ref_wr_q <= ref_wr_q + 1'b1;
        end else if (closes) begin
          ref_q[ref_wr_q] <= closed_new;
          ref_wr_q <= ref_wr_q + 1'b1;
        end
        open_q       <= !closes;
        open_id_q    <= mem_ni_rid;
        open_beats_q <= slot;
      end
      if (head_pop) begin
        ref_rd_q <= ref_rd_q + 1'b1;
      end
      ref_count_q <= ref_count_q
          + REF_COUNT_W'(r_take && boundary)
          + REF_COUNT_W'(r_take && closes)
          - REF_COUNT_W'(head_pop);
    end
  end

  // flits hold one ID and close at RLAST, the fourth beat or a new ID
  a_head_flit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rpack_inj_head_valid |-> ref_count_q != '0
      && rpack_inj_head_rdata.id == ref_q[ref_rd_q].id
      && rpack_inj_head_rdata.count == ref_q[ref_rd_q].count
      && rpack_inj_head_rdata.last == ref_q[ref_rd_q].last);

  a_head_zero_pad :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rpack_inj_head_valid |-> zero_pad_ok);

  a_head_exists :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rpack_inj_head_valid == (ref_count_q != '0));

  // source queue and packer never overflow
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ref_count_q <= REF_COUNT_W'(ENTRIES));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      closed_q == COUNT_W'(ENTRIES) |-> !ni_mem_rready);

  // head holds until popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rpack_inj_head_valid && !inj_rpack_head_pop |=> rpack_inj_head_valid
      && $stable(
      rpack_inj_head_rdata
  ));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_rpack_head_pop |-> rpack_inj_head_valid);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rpack_conn_empty == ((ref_count_q == '0) && !open_q));

  a_closed_ready :
  assert property (@(posedge clk) disable iff (!armed_q)
      !rst_n || !conn_rpack_open |-> !ni_mem_rready);

endmodule

bind bfy_noc_mem_rpack bfy_noc_mem_rpack_sva u_bfy_noc_mem_rpack_sva (.*);
