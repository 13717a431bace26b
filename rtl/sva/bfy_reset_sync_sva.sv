// Checker for bfy_reset_sync

module bfy_reset_sync_sva (
    input logic clk,
    input logic arst_n,
    input logic rst_n_sync
);

  // release only on a clock edge, after the input has been released
  a_release_after_input :
  assert property (@(posedge clk) $rose(rst_n_sync) |-> $past(arst_n));

  // synchronized reset follows the input low at once
  a_assert_async :
  assert property (@(posedge clk) !arst_n |-> !rst_n_sync);

endmodule

bind bfy_reset_sync bfy_reset_sync_sva u_bfy_reset_sync_sva (.*);
