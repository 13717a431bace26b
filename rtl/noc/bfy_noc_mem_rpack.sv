// Memory NI R packer and R source queue

module bfy_noc_mem_rpack
  import bfy_noc_pkg::*;
#(
    localparam int unsigned ENTRIES = NOC_SRC_DEPTH,
    localparam int unsigned PTR_W   = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            conn_rpack_open,
    // R channel of the master
    input  logic           [  NOC_ID_W-1:0] mem_ni_rid,
    input  logic           [NOC_DATA_W-1:0] mem_ni_rdata,
    input  logic           [NOC_RESP_W-1:0] mem_ni_rresp,
    input  logic                            mem_ni_rlast,
    input  logic                            mem_ni_rvalid,
    output logic                            ni_mem_rready,
    // source queue head toward the inject unit
    output logic                            rpack_inj_head_valid,
    output bfy_noc_rdata_t                  rpack_inj_head_rdata,
    input  logic                            inj_rpack_head_pop,
    output logic                            rpack_conn_empty
);

  localparam logic [COUNT_W-1:0] CLOSE_ONE = COUNT_W'(1'b1);
  localparam logic [COUNT_W-1:0] CLOSE_TWO = CLOSE_ONE << 1;

  // The packer fills its flit in place in the queue entry after the closed
  // flits, so a closed flit is never copied. RREADY needs a free entry for
  // every beat, so the open flit and the closed flits never need more than
  // the queue's NOC_SRC_DEPTH entries.
  bfy_noc_rdata_t [ENTRIES-1:0] entry_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] closed_q;
  logic [NOC_BEAT_CNT_W-1:0] fill_q;

  logic [PTR_W-1:0] wr_ptr_next;
  logic [PTR_W-1:0] rd_ptr_next;
  logic packing;
  logic id_change;
  logic r_take;
  logic head_pop;
  logic [PTR_W-1:0] beat_entry;
  logic [NOC_BEAT_CNT_W-1:0] beat_slot;
  logic beat_closes;
  logic [COUNT_W-1:0] close_count;
  logic [COUNT_W-1:0] closed_d;
  logic [PTR_W-1:0] wr_ptr_d;
  logic [NOC_BEAT_CNT_W-1:0] fill_d;

  assign wr_ptr_next = (wr_ptr_q == PTR_W'(ENTRIES - 1)) ? '0 : wr_ptr_q + 1'b1;
  assign rd_ptr_next = (rd_ptr_q == PTR_W'(ENTRIES - 1)) ? '0 : rd_ptr_q + 1'b1;

  // accept a beat while it has an entry
  assign packing = (fill_q != '0);
  assign id_change = packing && (mem_ni_rid != entry_q[wr_ptr_q].id);
  assign ni_mem_rready = conn_rpack_open
      && (closed_q != COUNT_W'(ENTRIES))
      && !(id_change && (closed_q == COUNT_W'(ENTRIES - 1)));
  assign r_take = mem_ni_rvalid && ni_mem_rready;
  assign head_pop = inj_rpack_head_pop && rpack_inj_head_valid;

  // A beat of a new ID closes the open flit and starts the next entry in the
  // same cycle.
  assign beat_entry = id_change ? wr_ptr_next : wr_ptr_q;
  assign beat_slot = id_change ? '0 : fill_q;
  assign beat_closes = mem_ni_rlast || (beat_slot == NOC_BEAT_CNT_W'(NOC_FLIT_BEATS - 1));
  assign close_count = r_take ? COUNT_W'(id_change) + COUNT_W'(beat_closes) : '0;
  assign closed_d = closed_q + close_count - COUNT_W'(head_pop);
  assign fill_d = beat_closes ? '0 : beat_slot + 1'b1;

  // advance the tail past closed flits
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (close_count == CLOSE_ONE) begin
      wr_ptr_d = wr_ptr_next;
    end else if (close_count == CLOSE_TWO) begin
      wr_ptr_d = (wr_ptr_next == PTR_W'(ENTRIES - 1)) ? '0 : wr_ptr_next + 1'b1;
    end
  end

  // track pointers, closed flits and the open flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      closed_q <= '0;
      fill_q   <= '0;
    end else begin
      if (r_take) begin
        wr_ptr_q <= wr_ptr_d;
        fill_q   <= fill_d;
      end
      if (head_pop) begin
        rd_ptr_q <= rd_ptr_next;
      end
      if (r_take || head_pop) begin
        closed_q <= closed_d;
      end
    end
  end

  // write the beat into its entry, data path only
  for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
    localparam logic [PTR_W-1:0] INDEX_PTR = PTR_W'(index);

    for (genvar beat = 0; beat < NOC_FLIT_BEATS; beat++) begin : g_beat
      localparam logic [NOC_BEAT_CNT_W-1:0] BEAT_SLOT = NOC_BEAT_CNT_W'(beat);

      always_ff @(posedge clk) begin
        if (r_take && (beat_entry == INDEX_PTR) && (beat_slot == BEAT_SLOT)) begin
          entry_q[index].beat[beat] <= {mem_ni_rdata, mem_ni_rresp};
        end
      end
    end

    always_ff @(posedge clk) begin
      if (r_take && (beat_entry == INDEX_PTR)) begin
        entry_q[index].id    <= mem_ni_rid;
        entry_q[index].count <= beat_slot;
        entry_q[index].last  <= mem_ni_rlast;
      end
    end
  end

  // present the oldest closed flit, beats past its count zero
  always_comb begin
    rpack_inj_head_rdata = entry_q[rd_ptr_q];
    for (int unsigned beat = 1; beat < NOC_FLIT_BEATS; beat++) begin
      if (NOC_BEAT_CNT_W'(beat) > entry_q[rd_ptr_q].count) begin
        rpack_inj_head_rdata.beat[beat] = '0;
      end
    end
  end

  assign rpack_inj_head_valid = (closed_q != '0);
  assign rpack_conn_empty = (closed_q == '0) && !packing;

endmodule
