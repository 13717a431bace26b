// Checker for bfy_sync

module bfy_sync_sva #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] async_d,
    input logic [WIDTH-1:0] sync_q
);

  // a held input reaches the output after the chain
  a_settles :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      async_d
  ) [* STAGES + 1] |-> sync_q == async_d);

endmodule

bind bfy_sync bfy_sync_sva #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_bfy_sync_sva (.*);
