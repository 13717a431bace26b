// Checker for bfy_fifo

module bfy_fifo_sva #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               wr_valid,
    input logic               wr_ready,
    input logic [  WIDTH-1:0] wr_data,
    input logic               rd_valid,
    input logic               rd_ready,
    input logic [  WIDTH-1:0] rd_data,
    input logic [COUNT_W-1:0] count
);

  // occupancy stays within depth
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  // no push into a full FIFO is taken
  a_full_blocks_push :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !wr_ready);

  // empty FIFO presents nothing
  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !rd_valid);

  // occupancy follows the handshakes
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      wr_valid && wr_ready
  )) - COUNT_W'($past(
      rd_valid && rd_ready
  )));

  // a push into an empty FIFO is presented next
  a_empty_push_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count == '0) && wr_valid && wr_ready |=> rd_valid && rd_data == $past(
      wr_data
  ));

  // head entry holds while not popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ));

endmodule

bind bfy_fifo bfy_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bfy_fifo_sva (.*);
