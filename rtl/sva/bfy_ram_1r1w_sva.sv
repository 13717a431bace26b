// Checker for bfy_ram_1r1w

module bfy_ram_1r1w_sva #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned BYTE_W = 8,
    localparam int unsigned NUM_BYTES = WIDTH / BYTE_W,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 wr_en,
    input logic [   ADDR_W-1:0] wr_addr,
    input logic [NUM_BYTES-1:0] wr_byte_en,
    input logic [    WIDTH-1:0] wr_data,
    input logic                 rd_en,
    input logic [   ADDR_W-1:0] rd_addr,
    input logic [    WIDTH-1:0] rd_data
);

  // addresses stay inside the array
  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> wr_addr < ADDR_W'(DEPTH - 1) || wr_addr == ADDR_W'(DEPTH - 1));

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> rd_addr < ADDR_W'(DEPTH - 1) || rd_addr == ADDR_W'(DEPTH - 1));

  // written bytes read back on the next access
  a_write_read :
  assert property (@(posedge clk) wr_en && (wr_byte_en == '1) ##1 rd_en && (rd_addr == $past(
      wr_addr
  )) && !(wr_en && wr_addr == rd_addr) |=> rd_data == $past(
      wr_data, 2
  ));

endmodule

bind bfy_ram_1r1w bfy_ram_1r1w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .BYTE_W(BYTE_W)
) u_bfy_ram_1r1w_sva (.*);
