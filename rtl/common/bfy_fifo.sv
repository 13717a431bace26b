// Synchronous FIFO with first-word fall-through

module bfy_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               wr_valid,
    output logic               wr_ready,
    input  logic [  WIDTH-1:0] wr_data,
    output logic               rd_valid,
    input  logic               rd_ready,
    output logic [  WIDTH-1:0] rd_data,
    output logic [COUNT_W-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign wr_ready = (count_q != COUNT_W'(DEPTH));
  assign rd_valid = (count_q != '0);
  assign push = wr_valid && wr_ready;
  assign pop = rd_valid && rd_ready;
  assign rd_data = entry_q[rd_ptr_q];
  assign count = count_q;

  // advance pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // store pushed entries, data path only
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_entry
    localparam logic [PTR_W-1:0] SLOT_PTR = PTR_W'(slot);

    always_ff @(posedge clk) begin
      if (push && (wr_ptr_q == SLOT_PTR)) begin
        entry_q[slot] <= wr_data;
      end
    end
  end

endmodule
