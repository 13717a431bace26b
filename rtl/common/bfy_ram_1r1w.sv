// One-read one-write memory with byte enables and registered read data

module bfy_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned BYTE_W = 8,
    localparam int unsigned NUM_BYTES = WIDTH / BYTE_W,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [   ADDR_W-1:0] wr_addr,
    input  logic [NUM_BYTES-1:0] wr_byte_en,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic                 rd_en,
    input  logic [   ADDR_W-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data
);

  // Arrays up to 4,096 bits stay flops because the PDK's macros have no
  // write mask. A larger array must map to a macro and use no byte enables.
  localparam int unsigned MACRO_THRESHOLD = 4096;

  if (WIDTH * DEPTH > MACRO_THRESHOLD) begin : g_macro_check
    $error("bfy_ram_1r1w: arrays over 4096 bits need a macro mapping");
  end

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [WIDTH-1:0] wr_bit_en;
  logic [WIDTH-1:0] rd_data_q;

  // expand byte enables to bit enables
  always_comb begin
    for (int unsigned b = 0; b < NUM_BYTES; b++) begin
      wr_bit_en[b*BYTE_W+:BYTE_W] = {BYTE_W{wr_byte_en[b]}};
    end
  end

  // write each line under its own enable
  for (genvar line = 0; line < DEPTH; line++) begin : g_line
    localparam logic [ADDR_W-1:0] LINE_ADDR = ADDR_W'(line);
    logic line_wr_en;

    assign line_wr_en = wr_en && (wr_addr == LINE_ADDR);

    always_ff @(posedge clk) begin
      if (line_wr_en) begin
        mem_q[line] <= (mem_q[line] & ~wr_bit_en) | (wr_data & wr_bit_en);
      end
    end
  end

  // registered read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem_q[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
