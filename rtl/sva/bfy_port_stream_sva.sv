// Checker for bfy_port_stream

module bfy_port_stream_sva (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic wrf_str_line_valid,
    input logic rdf_str_line_valid,
    input logic rdb_str_line_free,
    input logic str_wrf_line_take,
    input logic str_rdf_line_take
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

  // one line per cycle, a ready write first
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !(str_wrf_line_take && str_rdf_line_take));

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      advance && wrf_str_line_valid |-> str_wrf_line_take);

  a_read_enters :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      advance && !wrf_str_line_valid && rdf_str_line_valid && rdb_str_line_free
      |-> str_rdf_line_take);

  a_read_needs_line :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      str_rdf_line_take |-> rdf_str_line_valid && rdb_str_line_free);

endmodule

bind bfy_port_stream bfy_port_stream_sva u_bfy_port_stream_sva (.*);
