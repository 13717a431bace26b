// AW and W acceptance and write buffer

module bfy_port_wr_front
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W = AXI_ID_W_DEFAULT,
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W,
    localparam int unsigned NLINES_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [   AXI_ID_W-1:0] s_axi_awid,
    input  logic       [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic       [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic       [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic       [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                         s_axi_awvalid,
    output logic                         s_axi_awready,
    input  logic       [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic       [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                         s_axi_wvalid,
    output logic                         s_axi_wready,
    input  logic                         port_wrf_aw_open,
    input  logic                         port_wrf_w_open,
    input  logic       [ AXI_ADDR_W-1:0] map_front_limit,
    input  logic                         map_front_none,
    output logic                         wrf_str_line_valid,
    output logic       [LINE_ADDR_W-1:0] wrf_str_line_addr,
    output logic       [  BUF_IDX_W-1:0] wrf_str_line_idx,
    input  logic                         str_wrf_line_take,
    input  logic                         wdp_port_line_read,
    input  logic       [  BUF_IDX_W-1:0] wdp_port_line_idx,
    output bfy_wline_t                   port_wdp_line,
    input  logic                         wdp_port_wr_done,
    output logic                         wrf_wrb_desc_valid,
    output logic                         wrf_wrb_desc_data_done,
    output logic       [   AXI_ID_W-1:0] wrf_wrb_desc_id,
    output logic       [ AXI_RESP_W-1:0] wrf_wrb_desc_resp,
    output logic       [   NLINES_W-1:0] wrf_wrb_desc_lines,
    input  logic                         wrb_wrf_burst_next,
    input  logic                         wrb_wrf_burst_done,
    output logic                         wrf_port_data_pending,
    output logic                         wrf_port_line_idle
);

  localparam int unsigned DEPTH = PORT_WR_OUTSTANDING;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned LINES = PORT_WBUF_LINES;
  localparam int unsigned LINE_PTR_W = BUF_IDX_W + 1;
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned LANE_W = $clog2(BEATS_PER_LINE);

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [AXI_RESP_W-1:0]  resp;
    logic [NLINES_W-1:0]    lines;
  } wr_burst_t;

  // burst table and pointers
  wr_burst_t [DEPTH-1:0] burst_q;
  logic [PTR_W-1:0] alloc_ptr_q;
  logic [PTR_W-1:0] data_ptr_q;
  logic [PTR_W-1:0] resp_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic aw_take;
  logic [AXI_RESP_W-1:0] aw_resp;
  logic [NLINES_W-1:0] aw_lines;
  logic [SLOT_W-1:0] data_slot;
  logic [SLOT_W-1:0] resp_slot;

  // write buffer lines, allocated and freed in order
  logic [LINES-1:0][LINE_ADDR_W-1:0] line_addr_q;
  logic [LINES-1:0] complete_q;
  logic [LINE_PTR_W-1:0] line_alloc_q;
  logic [LINE_PTR_W-1:0] line_enter_q;
  logic [LINE_PTR_W-1:0] line_done_q;
  logic line_room;

  // current W beat
  logic data_valid;
  logic data_dram;
  // The byte offset inside the lane does not steer W data.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAGE_W-1:0] beat_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_first;
  logic beat_last;
  logic beat_new_line;
  logic beat_revisit;
  logic beat_line_end;
  logic beat_alloc;
  logic w_take;
  logic [BUF_IDX_W-1:0] beat_idx;
  logic [BUF_IDX_W-1:0] line_idx_q;
  logic [BUF_IDX_W-1:0] first_idx_q;
  logic [LANE_W-1:0] beat_lane;
  logic [LINE_MASK_W-1:0] lane_strb;

  // line read for the write data path
  logic [LINE_W-1:0] read_data;
  logic [LINE_MASK_W-1:0] read_strb;

  // classify the burst on acceptance
  bfy_port_burst_info u_info (
      .burst_addr (s_axi_awaddr),
      .burst_len  (s_axi_awlen),
      .burst_size (s_axi_awsize),
      .burst_type (s_axi_awburst),
      .limit_mask (map_front_limit),
      .limit_none (map_front_none),
      .burst_resp (aw_resp),
      .burst_lines(aw_lines)
  );

  assign s_axi_awready = port_wrf_aw_open && (count_q != COUNT_W'(DEPTH));
  assign aw_take = s_axi_awvalid && s_axi_awready;

  always_ff @(posedge clk) begin
    if (aw_take) begin
      burst_q[alloc_ptr_q[SLOT_W-1:0]] <= '{
          id: s_axi_awid,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst,
          resp: aw_resp,
          lines: aw_lines
      };
    end
  end

  // walk the W beats of the oldest burst without data
  assign data_slot  = data_ptr_q[SLOT_W-1:0];
  assign data_valid = data_ptr_q != alloc_ptr_q;
  assign data_dram  = burst_q[data_slot].resp == AXI_RESP_OKAY;

  bfy_port_beat_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_addr    (burst_q[data_slot].addr[PAGE_W-1:0]),
      .desc_len     (burst_q[data_slot].len),
      .desc_size    (burst_q[data_slot].size),
      .desc_burst   (burst_q[data_slot].burst),
      .beat_take    (w_take),
      .beat_addr    (beat_addr),
      .beat_first   (beat_first),
      .beat_last    (beat_last),
      .beat_new_line(beat_new_line),
      .beat_revisit (beat_revisit),
      .beat_line_end(beat_line_end)
  );

  always_comb begin
    line_room = (line_alloc_q[BUF_IDX_W-1:0] != line_done_q[BUF_IDX_W-1:0])
        || (line_alloc_q[BUF_IDX_W] == line_done_q[BUF_IDX_W]);
    beat_alloc = data_dram && beat_new_line && !beat_revisit;

    // Beats of a FIXED or out-of-range burst store nothing but still wait
    // for a free line, as if they took one that is freed at once.
    if (data_dram && !beat_alloc) begin
      s_axi_wready = port_wrf_w_open && data_valid;
    end else begin
      s_axi_wready = port_wrf_w_open && data_valid && line_room;
    end
    w_take = s_axi_wvalid && s_axi_wready;

    if (beat_alloc) begin
      beat_idx = line_alloc_q[BUF_IDX_W-1:0];
    end else if (beat_new_line && beat_revisit) begin
      beat_idx = first_idx_q;
    end else begin
      beat_idx = line_idx_q;
    end

    beat_lane = beat_addr[LINE_OFFSET_W-1:LINE_OFFSET_W-LANE_W];
    for (int unsigned lane = 0; lane < BEATS_PER_LINE; lane++) begin
      lane_strb[lane*AXI_STRB_W+:AXI_STRB_W] = (beat_lane == LANE_W'(lane)) ? s_axi_wstrb : '0;
    end
  end

  // data and strobes under byte enables, strobes cleared by a new line
  bfy_ram_1r1w #(
      .WIDTH (LINE_W),
      .DEPTH (LINES),
      .BYTE_W(8)
  ) u_wbuf_data (
      .clk       (clk),
      .wr_en     (w_take && data_dram),
      .wr_addr   (beat_idx),
      .wr_byte_en(lane_strb),
      .wr_data   ({BEATS_PER_LINE{s_axi_wdata}}),
      .rd_en     (wdp_port_line_read),
      .rd_addr   (wdp_port_line_idx),
      .rd_data   (read_data)
  );

  bfy_ram_1r1w #(
      .WIDTH (LINE_MASK_W),
      .DEPTH (LINES),
      .BYTE_W(1)
  ) u_wbuf_strb (
      .clk       (clk),
      .wr_en     (w_take && data_dram),
      .wr_addr   (beat_idx),
      .wr_byte_en(beat_alloc ? {LINE_MASK_W{1'b1}} : lane_strb),
      .wr_data   (lane_strb),
      .rd_en     (wdp_port_line_read),
      .rd_addr   (wdp_port_line_idx),
      .rd_data   (read_strb)
  );

  // line bookkeeping on each beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_idx_q  <= '0;
      first_idx_q <= '0;
      complete_q  <= '0;
    end else if (w_take && data_dram) begin
      line_idx_q <= beat_idx;
      if (beat_first) begin
        first_idx_q <= beat_idx;
      end
      if (beat_alloc) begin
        complete_q[beat_idx] <= beat_line_end;
      end else if (beat_line_end) begin
        complete_q[beat_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take && beat_alloc) begin
      line_addr_q[beat_idx] <= {
        burst_q[data_slot].addr[AXI_ADDR_W-1:PAGE_W], beat_addr[PAGE_W-1:LINE_OFFSET_W]
      };
    end
  end

  // offer the oldest line once its data is complete
  assign wrf_str_line_valid = (line_enter_q != line_alloc_q) && complete_q[line_enter_q[BUF_IDX_W-1:0]];
  assign wrf_str_line_addr = line_addr_q[line_enter_q[BUF_IDX_W-1:0]];
  assign wrf_str_line_idx = line_enter_q[BUF_IDX_W-1:0];

  // A line stays taken until its data has left, so the write data path
  // reads it through the buffer's read port in its own time.
  assign port_wdp_line = '{data: read_data, mask: ~read_strb};

  // hand the B engine its burst
  assign resp_slot = resp_ptr_q[SLOT_W-1:0];
  assign wrf_wrb_desc_valid = resp_ptr_q != alloc_ptr_q;
  assign wrf_wrb_desc_data_done = resp_ptr_q != data_ptr_q;
  assign wrf_wrb_desc_id = burst_q[resp_slot].id;
  assign wrf_wrb_desc_resp = burst_q[resp_slot].resp;
  assign wrf_wrb_desc_lines = burst_q[resp_slot].lines;

  // advance pointers and outstanding count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= '0;
      data_ptr_q   <= '0;
      resp_ptr_q   <= '0;
      count_q      <= '0;
      line_alloc_q <= '0;
      line_enter_q <= '0;
      line_done_q  <= '0;
    end else begin
      if (aw_take) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (w_take && beat_last) begin
        data_ptr_q <= data_ptr_q + 1'b1;
      end
      if (wrb_wrf_burst_next) begin
        resp_ptr_q <= resp_ptr_q + 1'b1;
      end
      if (aw_take != wrb_wrf_burst_done) begin
        count_q <= aw_take ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (w_take && beat_alloc) begin
        line_alloc_q <= line_alloc_q + 1'b1;
      end
      if (str_wrf_line_take) begin
        line_enter_q <= line_enter_q + 1'b1;
      end
      if (wdp_port_wr_done) begin
        line_done_q <= line_done_q + 1'b1;
      end
    end
  end

  assign wrf_port_data_pending = data_valid;
  assign wrf_port_line_idle = line_done_q == line_alloc_q;

endmodule
