// AXI burst classification

module bfy_port_burst_info
  import bfy_pkg::*;
#(
    localparam int unsigned NLINES_W = 8
) (
    input  logic [ AXI_ADDR_W-1:0] burst_addr,
    input  logic [  AXI_LEN_W-1:0] burst_len,
    input  logic [ AXI_SIZE_W-1:0] burst_size,
    input  logic [AXI_BURST_W-1:0] burst_type,
    input  logic [ AXI_ADDR_W-1:0] limit_mask,
    input  logic                   limit_none,
    output logic [ AXI_RESP_W-1:0] burst_resp,
    output logic [   NLINES_W-1:0] burst_lines
);

  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PAGE_LINES = 1 << (PAGE_W - LINE_OFFSET_W);
  localparam logic [AXI_SIZE_W-1:0] MAX_SIZE = AXI_SIZE_W'($clog2(AXI_STRB_W));

  logic [PAGE_W-1:0] size_mask;
  logic [PAGE_W:0] incr_end;
  logic [PAGE_W-1:0] wrap_mask;
  logic [NLINES_W-1:0] incr_lines;
  logic [NLINES_W-1:0] wrap_lines;
  logic wrap_len_ok;
  logic page_revisit;
  logic bad_burst;
  logic out_of_range;

  always_comb begin
    size_mask = ~({PAGE_W{1'b1}} << burst_size);

    // last beat address, linear within the page
    incr_end = {1'b0, burst_addr[PAGE_W-1:0] & ~size_mask}
        + ((PAGE_W + 1)'(burst_len) << burst_size);
    incr_lines = NLINES_W'(incr_end >> LINE_OFFSET_W)
        - NLINES_W'(burst_addr[PAGE_W-1:LINE_OFFSET_W]) + NLINES_W'(1'b1);

    // wrap container, one line when it fits in a line
    wrap_mask = (PAGE_W'(burst_len) << burst_size) | size_mask;
    wrap_lines = NLINES_W'(wrap_mask >> LINE_OFFSET_W) + NLINES_W'(1'b1);

    // classify
    wrap_len_ok = (burst_len == 8'd1) || (burst_len == 8'd3) || (burst_len == 8'd7)
        || (burst_len == 8'd15);
    // An INCR burst that wraps in its page and comes back to its first line
    // would need that line twice. It takes a 4 KB crossing with 256 beats of
    // 16 bytes, so it is refused rather than split.
    page_revisit = (burst_type == AXI_BURST_INCR) && (incr_lines > NLINES_W'(PAGE_LINES));
    bad_burst = (burst_type == AXI_BURST_FIXED) || (burst_type == 2'b11)
        || (burst_size > MAX_SIZE) || ((burst_type == AXI_BURST_WRAP) && !wrap_len_ok)
        || page_revisit;
    out_of_range = limit_none || |(burst_addr & limit_mask);

    if (out_of_range) begin
      burst_resp = AXI_RESP_DECERR;
    end else if (bad_burst) begin
      burst_resp = AXI_RESP_SLVERR;
    end else begin
      burst_resp = AXI_RESP_OKAY;
    end

    if (burst_resp != AXI_RESP_OKAY) begin
      burst_lines = '0;
    end else if (burst_type == AXI_BURST_WRAP) begin
      burst_lines = wrap_lines;
    end else begin
      burst_lines = incr_lines;
    end
  end

endmodule
