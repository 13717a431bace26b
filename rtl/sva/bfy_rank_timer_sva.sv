// Checker for bfy_rank_timer

module bfy_rank_timer_sva
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_BG_P = NUM_BG
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input bfy_timing_t                                cfg_timing,
    input bfy_issue_t  [NUM_PHASE-1:0]                arb_rank_place,
    input logic        [ NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_act_ok,
    input logic        [ NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_rd_ok,
    input logic        [ NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_wr_ok
);

  // Absolute DRAM clocks, kept apart from the design's down-counters. Clock
  // 4c + p stands for phase p of a command placed in cycle c.
  localparam int unsigned CLOCK_W = 48;
  localparam int unsigned NUM_FAW = 4;

  typedef logic [CLOCK_W-1:0] clock_t;

  typedef struct packed {
    logic [NUM_BG_P-1:0] act_seen;
    clock_t [NUM_BG_P-1:0] act_at;
    logic [NUM_FAW-1:0] faw_seen;
    clock_t [NUM_FAW-1:0] faw_at;
    logic [NUM_BG_P-1:0] rdwr_seen;
    clock_t [NUM_BG_P-1:0] rdwr_at;
    logic [NUM_BG_P-1:0] wr_seen;
    clock_t [NUM_BG_P-1:0] wr_at;
    logic rd_seen;
    clock_t rd_at;
  } history_t;

  clock_t cycle_clock_q;
  history_t history_q;
  history_t history_d;
  logic [NUM_PHASE-1:0] placed_ok;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] act_expect;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rd_expect;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] wr_expect;

  function automatic clock_t gap(input logic [T_SHORT_W-1:0] value);
    return clock_t'(value);
  endfunction

  function automatic logic after(input logic seen, input clock_t last, input clock_t distance,
                                 input clock_t now);
    return !seen || (now >= last + distance);
  endfunction

  // Each rule reads only its own fields of the history and timing structs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic act_legal(input history_t hist, input int unsigned group,
                                     input clock_t now, input bfy_timing_t timing);
    logic ok;
    ok = after(hist.faw_seen[NUM_FAW-1], hist.faw_at[NUM_FAW-1], gap(timing.t_faw), now);
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      ok = ok && after(
          hist.act_seen[g],
          hist.act_at[g],
          (g == group) ? gap(
              timing.t_rrd_l
          ) : gap(
              timing.t_rrd_s
          ),
          now
      );
    end
    return ok;
  endfunction

  function automatic logic rd_legal(input history_t hist, input int unsigned group,
                                    input clock_t now, input bfy_timing_t timing);
    logic ok;
    ok = 1'b1;
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      ok = ok && after(
          hist.rdwr_seen[g],
          hist.rdwr_at[g],
          (g == group) ? gap(
              timing.t_ccd_l
          ) : gap(
              timing.t_ccd_s
          ),
          now
      );
      ok = ok && after(
          hist.wr_seen[g],
          hist.wr_at[g],
          gap(
              timing.cwl
          ) + clock_t'(4) + ((g == group) ? gap(
              timing.t_wtr_l
          ) : gap(
              timing.t_wtr_s
          )),
          now
      );
    end
    return ok;
  endfunction

  function automatic logic wr_legal(input history_t hist, input int unsigned group,
                                    input clock_t now, input bfy_timing_t timing);
    logic ok;
    ok = after(hist.rd_seen, hist.rd_at, gap(timing.t_rtw), now);
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      ok = ok && after(
          hist.rdwr_seen[g],
          hist.rdwr_at[g],
          (g == group) ? gap(
              timing.t_ccd_l
          ) : gap(
              timing.t_ccd_s
          ),
          now
      );
    end
    return ok;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // what the vectors must say, from commands of earlier cycles
  always_comb begin
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      for (int unsigned p = 0; p < NUM_PHASE; p++) begin
        act_expect[g][p] = act_legal(history_q, g, cycle_clock_q + clock_t'(p), cfg_timing);
        rd_expect[g][p]  = rd_legal(history_q, g, cycle_clock_q + clock_t'(p), cfg_timing);
        wr_expect[g][p]  = wr_legal(history_q, g, cycle_clock_q + clock_t'(p), cfg_timing);
      end
    end
  end

  // walk the phases in clock order, each placed command against all before it
  always_comb begin
    history_d = history_q;
    placed_ok = '1;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      clock_t now;
      int unsigned group;
      now   = cycle_clock_q + clock_t'(p);
      group = 32'(arb_rank_place[p].bank[BANK_W-1:BA_W]);
      if (arb_rank_place[p].valid) begin
        if (arb_rank_place[p].cmd == CMD_ACT) begin
          placed_ok[p] = (group < NUM_BG_P) && act_legal(history_d, group, now, cfg_timing);
          if (group < NUM_BG_P) begin
            history_d.act_seen[group] = 1'b1;
            history_d.act_at[group]   = now;
          end
          for (int unsigned k = NUM_FAW - 1; k > 0; k--) begin
            history_d.faw_seen[k] = history_d.faw_seen[k-1];
            history_d.faw_at[k]   = history_d.faw_at[k-1];
          end
          history_d.faw_seen[0] = 1'b1;
          history_d.faw_at[0]   = now;
        end else if ((arb_rank_place[p].cmd == CMD_RD) || (arb_rank_place[p].cmd == CMD_WR)) begin
          if (arb_rank_place[p].cmd == CMD_RD) begin
            placed_ok[p] = (group < NUM_BG_P) && rd_legal(history_d, group, now, cfg_timing);
            history_d.rd_seen = 1'b1;
            history_d.rd_at = now;
          end else begin
            placed_ok[p] = (group < NUM_BG_P) && wr_legal(history_d, group, now, cfg_timing);
            if (group < NUM_BG_P) begin
              history_d.wr_seen[group] = 1'b1;
              history_d.wr_at[group]   = now;
            end
          end
          if (group < NUM_BG_P) begin
            history_d.rdwr_seen[group] = 1'b1;
            history_d.rdwr_at[group]   = now;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_clock_q <= '0;
      history_q <= '0;
    end else begin
      cycle_clock_q <= cycle_clock_q + clock_t'(NUM_PHASE);
      history_q <= history_d;
    end
  end

  for (genvar p = 0; p < NUM_PHASE; p++) begin : g_phase
    // every placed ACT, RD and WR meets the rank rules
    a_placed_legal :
    assert property (@(posedge clk) disable iff (!rst_n) placed_ok[p]);
  end

  // vectors are exactly the rank rules, neither loose nor pessimistic
  a_act_vector_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rank_arb_act_ok == act_expect);

  a_rd_vector_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rank_arb_rd_ok == rd_expect);

  a_wr_vector_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rank_arb_wr_ok == wr_expect);

endmodule

bind bfy_rank_timer bfy_rank_timer_sva #(.NUM_BG_P(NUM_BG_P)) u_bfy_rank_timer_sva (.*);
