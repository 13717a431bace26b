// Port stream, one line access per cycle

module bfy_port_stream
  import bfy_pkg::*;
#(
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   wrf_str_line_valid,
    input  logic [LINE_ADDR_W-1:0] wrf_str_line_addr,
    input  logic [  BUF_IDX_W-1:0] wrf_str_line_idx,
    output logic                   str_wrf_line_take,
    input  logic                   rdf_str_line_valid,
    input  logic [LINE_ADDR_W-1:0] rdf_str_line_addr,
    output logic                   str_rdf_line_take,
    input  logic                   rdb_str_line_free,
    input  logic [  BUF_IDX_W-1:0] rdb_str_line_idx,
    output logic                   str_rdb_line_reserve,
    output logic                   str_map_valid,
    output logic                   str_map_write,
    output logic [LINE_ADDR_W-1:0] str_map_line_addr,
    output logic [  BUF_IDX_W-1:0] str_map_buf_idx,
    input  logic                   map_str_ready
);

  logic advance;
  logic enter_write;
  logic enter_read;
  logic valid_q;
  logic write_q;
  logic [LINE_ADDR_W-1:0] line_addr_q;
  logic [BUF_IDX_W-1:0] buf_idx_q;

  // a ready write line goes ahead of a ready read line
  always_comb begin
    advance = !valid_q || map_str_ready;
    enter_write = advance && wrf_str_line_valid;
    enter_read = advance && !wrf_str_line_valid && rdf_str_line_valid && rdb_str_line_free;
  end

  assign str_wrf_line_take = enter_write;
  assign str_rdf_line_take = enter_read;
  assign str_rdb_line_reserve = enter_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      write_q     <= 1'b0;
      line_addr_q <= '0;
      buf_idx_q   <= '0;
    end else if (advance) begin
      valid_q <= enter_write || enter_read;
      if (enter_write || enter_read) begin
        write_q     <= enter_write;
        line_addr_q <= enter_write ? wrf_str_line_addr : rdf_str_line_addr;
        buf_idx_q   <= enter_write ? wrf_str_line_idx : rdb_str_line_idx;
      end
    end
  end

  assign str_map_valid = valid_q;
  assign str_map_write = write_q;
  assign str_map_line_addr = line_addr_q;
  assign str_map_buf_idx = buf_idx_q;

endmodule
