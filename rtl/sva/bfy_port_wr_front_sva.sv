// Checker for bfy_port_wr_front

module bfy_port_wr_front_sva
  import bfy_pkg::*;
#(
    localparam int unsigned LINES = PORT_WBUF_LINES,
    localparam int unsigned LINE_PTR_W = BUF_IDX_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [LINE_PTR_W-1:0] line_alloc_q,
    input logic [LINE_PTR_W-1:0] line_enter_q,
    input logic [LINE_PTR_W-1:0] line_done_q,
    input logic [     LINES-1:0] complete_q,
    input logic                  line_room,
    input logic                  w_take,
    input logic                  beat_alloc,
    input logic                  str_wrf_line_take,
    input logic                  wdp_port_line_read,
    input logic [ BUF_IDX_W-1:0] wdp_port_line_idx,
    input logic                  wdp_port_wr_done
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

  logic [LINE_PTR_W-1:0] allocated;
  logic [LINE_PTR_W-1:0] entered;
  logic [LINE_PTR_W-1:0] read_offset;

  // line pointers stay in order: done, enter, alloc
  assign allocated = line_alloc_q - line_done_q;
  assign entered = line_enter_q - line_done_q;
  assign read_offset = {1'b0, wdp_port_line_idx - line_done_q[BUF_IDX_W-1:0]};

  a_line_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      allocated <= LINE_PTR_W'(LINES) && entered <= allocated);

  // a new line is allocated only into room
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) w_take && beat_alloc |-> line_room);

  // only complete lines enter the stream
  a_enter_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      str_wrf_line_take |-> line_enter_q != line_alloc_q
      && complete_q[line_enter_q[BUF_IDX_W-1:0]]);

  // a read and a completion need a line that has entered the stream
  a_read_entered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      wdp_port_line_read |-> read_offset < entered);

  a_done_entered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      wdp_port_wr_done |-> line_done_q != line_enter_q);

endmodule

bind bfy_port_wr_front bfy_port_wr_front_sva u_bfy_port_wr_front_sva (.*);
