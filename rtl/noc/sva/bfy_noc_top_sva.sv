// Checker for bfy_noc_top

module bfy_noc_top_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P       = NOC_NX,
    parameter  int unsigned NY_P       = NOC_NY,
    localparam int unsigned NUM_NODE_P = NX_P * NY_P
) (
    input logic                                        clk,
    input logic                                        core_rst_n,
    input logic [      NUM_NODE_P-1:0][NOC_SLOT_W-1:0] ni_regs_slot,
    input logic [    NOC_PERIOD_W-1:0]                 regs_noc_period,
    input logic                                        regs_noc_start,
    input logic [NOC_START_STAGES-1:0]                 start_stage_q,
    input logic                                        regs_ni_start,
    input logic                                        regs_ni_run,
    input logic [      NUM_NODE_P-1:0]                 router_regs_coll
);

  logic out_of_reset_q;

  // mark the first core cycle
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // every slot counter equal in every cycle
  for (genvar n = 1; n < NUM_NODE_P; n++) begin : g_node
    a_slot_equal :
    assert property (@(posedge clk) disable iff (!core_rst_n) ni_regs_slot[n] == ni_regs_slot[0]);
  end

  a_slot_zero_after_reset :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      out_of_reset_q || (ni_regs_slot[0] == '0));

  a_slot_zero_after_start :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      regs_ni_start |=> ni_regs_slot[0] == '0);

  a_slot_in_period :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !regs_ni_run || (NOC_PERIOD_W'(ni_regs_slot[0]) < regs_noc_period));

  // start stages and port opening
  a_start_stages :
  assert property (@(posedge clk) disable iff (!core_rst_n) regs_ni_start == $past(
      regs_noc_start, NOC_START_STAGES
  ));

  a_closed_while_starting :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      !(regs_ni_run && (regs_noc_start || (start_stage_q != '0))));

  // a checked schedule never collides
  a_no_collision :
  assert property (@(posedge clk) disable iff (!core_rst_n) router_regs_coll == '0);

endmodule

bind bfy_noc_top bfy_noc_top_sva #(
    .NX_P(NX_P),
    .NY_P(NY_P)
) u_bfy_noc_top_sva (.*);
