// Beat walker for one AXI burst

module bfy_port_beat_walk
  import bfy_pkg::*;
#(
    localparam int unsigned PAGE_W = 12
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [     PAGE_W-1:0] desc_addr,
    input  logic [  AXI_LEN_W-1:0] desc_len,
    input  logic [ AXI_SIZE_W-1:0] desc_size,
    input  logic [AXI_BURST_W-1:0] desc_burst,
    input  logic                   beat_take,
    output logic [     PAGE_W-1:0] beat_addr,
    output logic                   beat_first,
    output logic                   beat_last,
    output logic                   beat_new_line,
    output logic                   beat_revisit,
    output logic                   beat_line_end
);

  logic                 busy_q;
  logic [   PAGE_W-1:0] addr_q;
  logic [AXI_LEN_W-1:0] count_q;
  logic                 new_line_q;

  logic [   PAGE_W-1:0] size_mask;
  logic [   PAGE_W-1:0] wrap_mask;
  logic [   PAGE_W-1:0] step_addr;
  logic [   PAGE_W-1:0] next_addr;
  logic [AXI_LEN_W-1:0] beat_index;
  logic                 next_new_line;
  logic                 revisit_burst;
  logic                 in_first_line;

  always_comb begin
    size_mask  = ~({PAGE_W{1'b1}} << desc_size);
    wrap_mask  = (PAGE_W'(desc_len) << desc_size) | size_mask;

    // current beat, straight from the descriptor on the first beat
    beat_addr  = busy_q ? addr_q : desc_addr;
    beat_index = busy_q ? count_q : '0;

    // next beat address, INCR stays inside the 4 KB page
    step_addr  = (beat_addr & ~size_mask) + (PAGE_W'(1'b1) << desc_size);
    case (desc_burst)
      AXI_BURST_INCR: next_addr = step_addr;
      AXI_BURST_WRAP: next_addr = (beat_addr & ~wrap_mask) | (step_addr & wrap_mask);
      default: next_addr = beat_addr;
    endcase
    next_new_line = next_addr[PAGE_W-1:LINE_OFFSET_W] != beat_addr[PAGE_W-1:LINE_OFFSET_W];

    // A wrap over several lines that starts inside a line comes back to its
    // first line at the end, so that line ends only with the last beat.
    revisit_burst = (desc_burst == AXI_BURST_WRAP)
        && (wrap_mask[PAGE_W-1:LINE_OFFSET_W] != '0)
        && (desc_addr[LINE_OFFSET_W-1:0] != '0);
    in_first_line = beat_addr[PAGE_W-1:LINE_OFFSET_W] == desc_addr[PAGE_W-1:LINE_OFFSET_W];

    beat_first = !busy_q;
    beat_last = beat_index == desc_len;
    beat_new_line = busy_q ? new_line_q : 1'b1;
    beat_revisit = busy_q && new_line_q && revisit_burst && in_first_line;
    beat_line_end = beat_last || (next_new_line && !(revisit_burst && in_first_line));
  end

  // step to the next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      addr_q     <= '0;
      count_q    <= '0;
      new_line_q <= 1'b0;
    end else if (beat_take) begin
      busy_q     <= !beat_last;
      addr_q     <= next_addr;
      count_q    <= beat_index + 1'b1;
      new_line_q <= next_new_line;
    end
  end

endmodule
