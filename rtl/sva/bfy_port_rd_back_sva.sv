// Checker for bfy_port_rd_back

module bfy_port_rd_back_sva
  import bfy_pkg::*;
#(
    localparam int unsigned LINES = PORT_RBUF_LINES,
    localparam int unsigned QUEUE_COUNT_W = $clog2(LINES + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        LINES-1:0] free_q,
    input logic [        LINES-1:0] filled_q,
    input logic                     rline_hit,
    input logic [    BUF_IDX_W-1:0] rline_idx,
    input logic                     str_rdb_line_reserve,
    input logic                     rdb_str_line_free,
    input logic [    BUF_IDX_W-1:0] rdb_str_line_idx,
    input logic                     queue_ready,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic                     out_take,
    input logic                     release_q,
    input logic [    BUF_IDX_W-1:0] release_idx_q
);

  // Simulation starts from random state, and the first edge can come before
  // the reset, so checks wait for the reset. Only this flag has an initial
  // value.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  // a reservation takes a free line and has queue room
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      str_rdb_line_reserve |-> rdb_str_line_free && free_q[rdb_str_line_idx] && queue_ready);

  // data arrives only for a reserved line still waiting for it
  a_fill_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      rline_hit |-> !free_q[rline_idx] && !filled_q[rline_idx]);

  // a line is released only after its data has been sent
  a_release_filled :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      out_take && release_q |-> !free_q[release_idx_q] && filled_q[release_idx_q]);

  // the queue never holds more lines than are reserved
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) int'(queue_count) + $countones(
      free_q
  ) <= int'(LINES));

endmodule

bind bfy_port_rd_back bfy_port_rd_back_sva u_bfy_port_rd_back_sva (.*);
