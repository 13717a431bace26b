// AR acceptance and read line split

module bfy_port_rd_front
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W = AXI_ID_W_DEFAULT,
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W,
    localparam int unsigned PAGE_W = 12,
    localparam int unsigned NLINES_W = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic                   port_rdf_open,
    input  logic [ AXI_ADDR_W-1:0] map_front_limit,
    input  logic                   map_front_none,
    output logic                   rdf_str_line_valid,
    output logic [LINE_ADDR_W-1:0] rdf_str_line_addr,
    input  logic                   str_rdf_line_take,
    output logic                   rdf_rdb_desc_valid,
    output logic [   AXI_ID_W-1:0] rdf_rdb_desc_id,
    output logic [     PAGE_W-1:0] rdf_rdb_desc_addr,
    output logic [  AXI_LEN_W-1:0] rdf_rdb_desc_len,
    output logic [ AXI_SIZE_W-1:0] rdf_rdb_desc_size,
    output logic [AXI_BURST_W-1:0] rdf_rdb_desc_burst,
    output logic [ AXI_RESP_W-1:0] rdf_rdb_desc_resp,
    input  logic                   rdb_rdf_burst_next,
    input  logic                   rdb_rdf_burst_done,
    output logic                   rdf_port_split_idle
);

  localparam int unsigned DEPTH = PORT_RD_OUTSTANDING;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned LINE_IDX_W = PAGE_W - LINE_OFFSET_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [AXI_RESP_W-1:0]  resp;
    logic [NLINES_W-1:0]    lines;
  } rd_burst_t;

  rd_burst_t [DEPTH-1:0] burst_q;
  logic [PTR_W-1:0] alloc_ptr_q;
  logic [PTR_W-1:0] split_ptr_q;
  logic [PTR_W-1:0] resp_ptr_q;
  logic [COUNT_W-1:0] count_q;

  logic split_busy_q;
  logic [LINE_IDX_W-1:0] split_line_q;
  logic [NLINES_W-1:0] split_index_q;

  logic ar_take;
  logic [AXI_RESP_W-1:0] ar_resp;
  logic [NLINES_W-1:0] ar_lines;
  logic [SLOT_W-1:0] split_slot;
  logic [SLOT_W-1:0] resp_slot;
  logic split_valid;
  logic split_dram;
  logic split_skip;
  logic split_last;
  logic [LINE_IDX_W-1:0] split_line;
  logic [LINE_IDX_W-1:0] split_wrap_mask;
  logic [LINE_IDX_W-1:0] split_line_next;
  logic [NLINES_W-1:0] split_index;

  // classify the burst on acceptance
  bfy_port_burst_info u_info (
      .burst_addr (s_axi_araddr),
      .burst_len  (s_axi_arlen),
      .burst_size (s_axi_arsize),
      .burst_type (s_axi_arburst),
      .limit_mask (map_front_limit),
      .limit_none (map_front_none),
      .burst_resp (ar_resp),
      .burst_lines(ar_lines)
  );

  assign s_axi_arready = port_rdf_open && (count_q != COUNT_W'(DEPTH));
  assign ar_take = s_axi_arvalid && s_axi_arready;

  // store accepted bursts
  always_ff @(posedge clk) begin
    if (ar_take) begin
      burst_q[alloc_ptr_q[SLOT_W-1:0]] <= '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: s_axi_arburst,
          resp: ar_resp,
          lines: ar_lines
      };
    end
  end

  // split the oldest burst into lines, one per cycle
  always_comb begin
    split_slot  = split_ptr_q[SLOT_W-1:0];
    split_valid = split_ptr_q != alloc_ptr_q;
    split_dram  = burst_q[split_slot].resp == AXI_RESP_OKAY;
    split_skip  = split_valid && !split_dram;

    split_line  = split_busy_q ? split_line_q : burst_q[split_slot].addr[PAGE_W-1:LINE_OFFSET_W];
    split_index = split_busy_q ? split_index_q : '0;
    split_last  = (split_index + 1'b1) == burst_q[split_slot].lines;

    // WRAP lines turn within their container, INCR lines within the page
    if (burst_q[split_slot].burst == AXI_BURST_WRAP) begin
      split_wrap_mask = LINE_IDX_W'(burst_q[split_slot].lines - 1'b1);
    end else begin
      split_wrap_mask = '1;
    end
    split_line_next = (split_line & ~split_wrap_mask) | ((split_line + 1'b1) & split_wrap_mask);

    rdf_str_line_valid = split_valid && split_dram;
    rdf_str_line_addr = {burst_q[split_slot].addr[AXI_ADDR_W-1:PAGE_W], split_line};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_busy_q  <= 1'b0;
      split_line_q  <= '0;
      split_index_q <= '0;
    end else if (str_rdf_line_take) begin
      split_busy_q  <= !split_last;
      split_line_q  <= split_line_next;
      split_index_q <= split_index + 1'b1;
    end
  end

  // hand the response engine its burst
  always_comb begin
    resp_slot = resp_ptr_q[SLOT_W-1:0];

    // A burst without lines waits until the split has passed it.
    rdf_rdb_desc_valid = (resp_ptr_q != alloc_ptr_q)
        && ((burst_q[resp_slot].resp == AXI_RESP_OKAY) || (resp_ptr_q != split_ptr_q));
    rdf_rdb_desc_id = burst_q[resp_slot].id;
    rdf_rdb_desc_addr = burst_q[resp_slot].addr[PAGE_W-1:0];
    rdf_rdb_desc_len = burst_q[resp_slot].len;
    rdf_rdb_desc_size = burst_q[resp_slot].size;
    rdf_rdb_desc_burst = burst_q[resp_slot].burst;
    rdf_rdb_desc_resp = burst_q[resp_slot].resp;
  end

  // advance pointers and outstanding count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      split_ptr_q <= '0;
      resp_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (ar_take) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (split_skip || (str_rdf_line_take && split_last)) begin
        split_ptr_q <= split_ptr_q + 1'b1;
      end
      if (rdb_rdf_burst_next) begin
        resp_ptr_q <= resp_ptr_q + 1'b1;
      end
      if (ar_take != rdb_rdf_burst_done) begin
        count_q <= ar_take ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign rdf_port_split_idle = split_ptr_q == alloc_ptr_q;

endmodule
