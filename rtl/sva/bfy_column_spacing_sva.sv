// Column command spacing on the issue bus

module bfy_column_spacing_sva
  import bfy_pkg::*;
(
    input logic                 clk,
    input logic                 checks_on,
    input logic [NUM_PHASE-1:0] column_now,
    input logic [NUM_PHASE-2:0] column_prev
);

  // The last three clocks of the previous cycle sit below this cycle's
  // phases, so every four-clock window is a slice.
  logic [2*NUM_PHASE-2:0] window;
  logic spacing_ok;

  assign window = {column_now, column_prev};

  // look for two commands within four clocks
  always_comb begin
    spacing_ok = 1'b1;
    for (int k = 0; k < int'(NUM_PHASE); k++) begin
      if ($countones(window[k+:NUM_PHASE]) > 1) begin
        spacing_ok = 1'b0;
      end
    end
  end

  a_column_spacing :
  assert property (@(posedge clk) disable iff (!checks_on) spacing_ok);

endmodule
