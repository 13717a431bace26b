// Read-return buffer and R channel

module bfy_port_rd_back
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W = AXI_ID_W_DEFAULT,
    parameter int unsigned REQ_INDEX = 0,
    localparam int unsigned PAGE_W = 12
) (
    input  logic                         clk,
    input  logic                         rst_n,
    output logic       [   AXI_ID_W-1:0] s_axi_rid,
    output logic       [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic       [ AXI_RESP_W-1:0] s_axi_rresp,
    output logic                         s_axi_rlast,
    output logic                         s_axi_rvalid,
    input  logic                         s_axi_rready,
    input  logic                         rdf_rdb_desc_valid,
    input  logic       [   AXI_ID_W-1:0] rdf_rdb_desc_id,
    input  logic       [     PAGE_W-1:0] rdf_rdb_desc_addr,
    input  logic       [  AXI_LEN_W-1:0] rdf_rdb_desc_len,
    input  logic       [ AXI_SIZE_W-1:0] rdf_rdb_desc_size,
    input  logic       [AXI_BURST_W-1:0] rdf_rdb_desc_burst,
    input  logic       [ AXI_RESP_W-1:0] rdf_rdb_desc_resp,
    output logic                         rdb_rdf_burst_next,
    output logic                         rdb_rdf_burst_done,
    output logic                         rdb_str_line_free,
    output logic       [  BUF_IDX_W-1:0] rdb_str_line_idx,
    input  logic                         str_rdb_line_reserve,
    input  bfy_rline_t                   rdp_port_rline,
    output logic                         rdb_port_fill_idle
);

  localparam int unsigned LINES = PORT_RBUF_LINES;
  localparam int unsigned LANE_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned QUEUE_COUNT_W = $clog2(LINES + 1);

  typedef logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] line_beats_t;

  // line state, free and filled
  logic [LINES-1:0] free_q;
  logic [LINES-1:0] filled_q;
  logic [LINES-1:0] err_q;
  logic [LINES-1:0] free_set;
  logic [LINES-1:0] free_clear;
  logic [LINES-1:0] fill_set;

  // reserved lines in stream order
  logic queue_valid;
  logic queue_pop;
  logic [BUF_IDX_W-1:0] queue_head;
  // The queue holds only reserved lines, so it fills no earlier than the
  // buffer and its own flow control is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // current beat
  // Only the lane of the beat address selects R data.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAGE_W-1:0] beat_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_first;
  logic beat_last;
  logic beat_new_line;
  logic beat_revisit;
  logic beat_line_end;
  logic beat_dram;
  logic beat_ready;
  logic beat_load;
  logic [BUF_IDX_W-1:0] beat_idx;
  logic [BUF_IDX_W-1:0] line_idx_q;
  logic [BUF_IDX_W-1:0] first_idx_q;

  // R output stage
  logic out_free;
  logic out_take;
  logic [AXI_ID_W-1:0] rid_q;
  logic [AXI_RESP_W-1:0] rresp_q;
  logic rlast_q;
  logic rvalid_q;
  logic [LANE_W-1:0] lane_q;
  logic zero_q;
  logic release_q;
  logic [BUF_IDX_W-1:0] release_idx_q;

  // buffer array
  logic rline_hit;
  logic [BUF_IDX_W-1:0] rline_idx;
  logic ram_rd_en;
  logic [LINE_W-1:0] ram_rd_data;
  line_beats_t ram_rd_beats;

  assign rline_hit = rdp_port_rline.valid && (rdp_port_rline.req == REQ_W'(REQ_INDEX));
  assign rline_idx = rdp_port_rline.buf_idx;

  bfy_ram_1r1w #(
      .WIDTH (LINE_W),
      .DEPTH (LINES),
      .BYTE_W(8)
  ) u_rbuf (
      .clk       (clk),
      .wr_en     (rline_hit),
      .wr_addr   (rline_idx),
      .wr_byte_en('1),
      .wr_data   (rdp_port_rline.data),
      .rd_en     (ram_rd_en),
      .rd_addr   (beat_idx),
      .rd_data   (ram_rd_data)
  );

  // offer the lowest free line to the stream
  always_comb begin
    rdb_str_line_free = |free_q;
    rdb_str_line_idx  = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        rdb_str_line_idx = BUF_IDX_W'(unsigned'(i));
      end
    end
  end

  bfy_fifo #(
      .WIDTH(BUF_IDX_W),
      .DEPTH(LINES)
  ) u_line_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(str_rdb_line_reserve),
      .wr_ready(queue_ready),
      .wr_data (rdb_str_line_idx),
      .rd_valid(queue_valid),
      .rd_ready(queue_pop),
      .rd_data (queue_head),
      .count   (queue_count)
  );

  // walk the beats of the oldest burst
  bfy_port_beat_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_addr    (rdf_rdb_desc_addr),
      .desc_len     (rdf_rdb_desc_len),
      .desc_size    (rdf_rdb_desc_size),
      .desc_burst   (rdf_rdb_desc_burst),
      .beat_take    (beat_load),
      .beat_addr    (beat_addr),
      .beat_first   (beat_first),
      .beat_last    (beat_last),
      .beat_new_line(beat_new_line),
      .beat_revisit (beat_revisit),
      .beat_line_end(beat_line_end)
  );

  always_comb begin
    beat_dram = rdf_rdb_desc_resp == AXI_RESP_OKAY;

    // pick the line of this beat
    if (beat_new_line && beat_revisit) begin
      beat_idx = first_idx_q;
    end else if (beat_new_line) begin
      beat_idx = queue_head;
    end else begin
      beat_idx = line_idx_q;
    end

    // a new line must have arrived in the buffer
    if (!beat_dram) begin
      beat_ready = 1'b1;
    end else if (beat_new_line && !beat_revisit) begin
      beat_ready = queue_valid && filled_q[queue_head];
    end else begin
      beat_ready = 1'b1;
    end

    out_free  = !rvalid_q || s_axi_rready;
    out_take  = rvalid_q && s_axi_rready;
    beat_load = rdf_rdb_desc_valid && beat_ready && out_free;
    queue_pop = beat_load && beat_dram && beat_new_line && !beat_revisit;
    ram_rd_en = beat_load && beat_dram && beat_new_line;
  end

  // track the current and first line of the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_idx_q  <= '0;
      first_idx_q <= '0;
    end else if (beat_load) begin
      line_idx_q <= beat_idx;
      if (beat_first) begin
        first_idx_q <= beat_idx;
      end
    end
  end

  // load the R output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q      <= 1'b0;
      rid_q         <= '0;
      rresp_q       <= AXI_RESP_OKAY;
      rlast_q       <= 1'b0;
      lane_q        <= '0;
      zero_q        <= 1'b0;
      release_q     <= 1'b0;
      release_idx_q <= '0;
    end else if (beat_load) begin
      rvalid_q      <= 1'b1;
      rid_q         <= rdf_rdb_desc_id;
      rlast_q       <= beat_last;
      lane_q        <= beat_addr[LINE_OFFSET_W-1:LINE_OFFSET_W-LANE_W];
      release_q     <= beat_dram && beat_line_end;
      release_idx_q <= beat_idx;
      if (!beat_dram) begin
        rresp_q <= rdf_rdb_desc_resp;
        zero_q  <= 1'b1;
      end else begin
        rresp_q <= err_q[beat_idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        zero_q  <= err_q[beat_idx];
      end
    end else if (out_take) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_rvalid = rvalid_q;
  assign s_axi_rid = rid_q;
  assign s_axi_rresp = rresp_q;
  assign s_axi_rlast = rlast_q;
  assign ram_rd_beats = line_beats_t'(ram_rd_data);
  assign s_axi_rdata = zero_q ? '0 : ram_rd_beats[lane_q];

  assign rdb_rdf_burst_next = beat_load && beat_last;
  assign rdb_rdf_burst_done = out_take && rlast_q;

  // reserve, fill and free buffer lines
  always_comb begin
    free_clear = '0;
    free_set   = '0;
    fill_set   = '0;
    if (str_rdb_line_reserve) begin
      free_clear[rdb_str_line_idx] = 1'b1;
    end
    if (out_take && release_q) begin
      free_set[release_idx_q] = 1'b1;
    end
    if (rline_hit) begin
      fill_set[rline_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q   <= '1;
      filled_q <= '0;
      err_q    <= '0;
    end else begin
      free_q   <= (free_q & ~free_clear) | free_set;
      filled_q <= (filled_q & ~free_clear) | fill_set;
      if (rline_hit) begin
        err_q[rline_idx] <= rdp_port_rline.err;
      end
    end
  end

  // reserved lines whose data has not arrived
  assign rdb_port_fill_idle = (~free_q & ~filled_q) == '0;

endmodule
