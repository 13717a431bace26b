// Checker for bfy_addr_map

module bfy_addr_map_sva
  import bfy_pkg::*;
#(
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [   NUM_BANK-1:0] cfg_part_mask,
    input logic                          str_map_valid,
    input logic                          str_map_write,
    input logic        [LINE_ADDR_W-1:0] str_map_line_addr,
    input logic        [  BUF_IDX_W-1:0] str_map_buf_idx,
    input logic                          map_str_ready,
    input logic                          port_sched_acc_valid,
    input bfy_access_t                   port_sched_acc,
    input logic                          sched_port_acc_ready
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

  // every access goes to a bank of the requestor
  a_bank_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      port_sched_acc_valid |-> cfg_part_mask[port_sched_acc.bank]);

  // stream holds its line while the mapper is blocked
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      str_map_valid && !map_str_ready |=> str_map_valid
      && $stable(
      {str_map_write, str_map_line_addr, str_map_buf_idx}
  ));

  // access toward the scheduler holds until taken
  a_acc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      port_sched_acc_valid && !sched_port_acc_ready |=> port_sched_acc_valid
      && $stable(
      port_sched_acc
  ));

endmodule

bind bfy_addr_map bfy_addr_map_sva u_bfy_addr_map_sva (.*);
