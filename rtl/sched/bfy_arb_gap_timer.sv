// Rank gap down-counter

module bfy_arb_gap_timer
  import bfy_pkg::*;
#(
    parameter int unsigned GAP_W = T_SHORT_W + 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [    GAP_W-1:0] cfg_gap,
    input  logic [NUM_PHASE-1:0] place_gap_hit,
    output logic [NUM_PHASE-1:0] gap_rank_ok_d
);

  localparam logic [GAP_W:0] CYCLE_CLOCKS = (GAP_W + 1)'(NUM_PHASE);

  logic [GAP_W-1:0] remain_q;
  logic [GAP_W-1:0] remain_d;
  logic [GAP_W-1:0] remain_step;
  logic [NUM_PHASE-1:0][GAP_W-1:0] remain_load;
  logic remain_en;

  // bit q set when a command at phase q clears a gap of this many clocks
  function automatic logic [NUM_PHASE-1:0] phase_ok(input logic [GAP_W-1:0] remain);
    logic [NUM_PHASE-1:0] ok;
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      ok[q] = (remain[GAP_W-1:PHASE_W] == '0) && (remain[PHASE_W-1:0] <= PHASE_W'(q));
    end
    return ok;
  endfunction

  // advance the window by one cycle
  assign remain_step = (remain_q[GAP_W-1:PHASE_W] != '0) ? remain_q - GAP_W'(NUM_PHASE) : '0;

  // restart from each possible phase, counted from the next cycle's phase 0
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic [GAP_W:0] reach;
      reach = {1'b0, cfg_gap} + (GAP_W + 1)'(p);
      remain_load[p] = (reach >= CYCLE_CLOCKS) ? GAP_W'(reach - CYCLE_CLOCKS) : '0;
    end
  end

  // select by the placed phase, everything else is ready before placement
  always_comb begin
    remain_d = '0;
    gap_rank_ok_d = '0;
    if (place_gap_hit == '0) begin
      remain_d = remain_step;
      gap_rank_ok_d = phase_ok(remain_step);
    end
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (place_gap_hit[p]) begin
        remain_d = remain_d | remain_load[p];
        gap_rank_ok_d = gap_rank_ok_d | phase_ok(remain_load[p]);
      end
    end
  end

  assign remain_en = (place_gap_hit != '0) || (remain_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remain_q <= '0;
    end else if (remain_en) begin
      remain_q <= remain_d;
    end
  end

endmodule
