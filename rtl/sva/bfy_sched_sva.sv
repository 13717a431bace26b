// Checker for bfy_sched

module bfy_sched_sva
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input bfy_timing_t                               cfg_timing,
    input logic        [NUM_REQ_P-1:0][NUM_BANK-1:0] cfg_part,
    input logic                                      regs_sched_init_start,
    input bfy_issue_t  [NUM_PHASE-1:0]               sched_issue,
    input bfy_slot_t   [NUM_REQ_P-1:0]               gen_arb_slot,
    input logic        [NUM_REQ_P-1:0]               gen_arb_withdraw,
    input logic        [NUM_REQ_P-1:0]               arb_gen_busy,
    input logic                                      ref_gen_due_early
);

  // Simulation starts with random flop and pin values, so checking waits for a first
  // reset. Only this flag has an initial value.
  logic reset_seen_q;
  logic checks_on;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= reset_seen_q;
    end
  end

  assign checks_on = rst_n && reset_seen_q;

  localparam int unsigned CLOCK_W = 40;
  localparam int unsigned SETTLE_W = 10;
  localparam int unsigned DUE_COUNT_W = 2;

  typedef logic [CLOCK_W-1:0] clock_t;

  // last commands of one bank, in absolute DRAM clocks
  typedef struct packed {
    logic   act_seen;
    clock_t act;
    logic   pre_seen;
    clock_t pre;
    logic   rd_seen;
    clock_t rd;
    logic   wr_seen;
    clock_t wr;
    logic   ref_seen;
    clock_t refresh;
    logic   open;
  } bank_history_t;

  clock_t cycle_q;
  logic [SETTLE_W-1:0] settle_q;
  bfy_timing_t timing_q;
  bank_history_t [NUM_BANK-1:0] history_q;
  bank_history_t [NUM_BANK-1:0] history_d;
  logic [NUM_PHASE-1:0] act_bad;
  logic [NUM_PHASE-1:0] col_bad;
  logic [NUM_PHASE-1:0] pre_bad;
  logic [NUM_PHASE-1:0] ref_bad;
  logic [NUM_PHASE-1:0] owner_bad;
  logic [NUM_REQ_P-1:0] held_q;
  clock_t ras_gap;
  clock_t rtp_gap;
  clock_t wr_gap;
  logic [NUM_REQ_P-1:0] own_issue;
  logic [NUM_REQ_P-1:0] own_twice;
  logic [DUE_COUNT_W-1:0] due_count_q;
  logic ref_on_bus;
  logic row_on_bus;

  function automatic logic fifo_command(input bfy_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_PRE) || (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  function automatic logic early(input logic seen, input clock_t at, input clock_t gap,
                                 input clock_t now);
    return seen && (now < at + gap);
  endfunction

  // a PRE to this bank now breaks tRAS, tRTP or write recovery
  function automatic logic pre_early(input logic act_seen, input clock_t act, input logic rd_seen,
                                     input clock_t rd, input logic wr_seen, input clock_t wr,
                                     input clock_t now, input clock_t ras_clocks,
                                     input clock_t rtp_clocks, input clock_t wr_clocks);
    return early(act_seen, act, ras_clocks, now) || early(rd_seen, rd, rtp_clocks, now) ||
        early(wr_seen, wr, wr_clocks, now);
  endfunction

  // count cycles and let checks settle after a timing change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      settle_q <= '0;
      timing_q <= '0;
    end else begin
      cycle_q  <= cycle_q + 1'b1;
      timing_q <= cfg_timing;
      if (timing_q != cfg_timing) begin
        settle_q <= '1;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign ras_gap = clock_t'(cfg_timing.t_ras);
  assign rtp_gap = clock_t'(cfg_timing.t_rtp);
  assign wr_gap  = clock_t'(cfg_timing.cwl) + clock_t'(NUM_PHASE) + clock_t'(cfg_timing.t_wr);

  // check each phase against the history, then fold it in
  always_comb begin
    history_d = history_q;
    act_bad   = '0;
    col_bad   = '0;
    pre_bad   = '0;
    ref_bad   = '0;
    owner_bad = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      clock_t now;
      logic valid;
      bfy_cmd_e cmd;
      logic [BANK_W-1:0] bank;
      bank_history_t target;
      valid = sched_issue[p].valid;
      cmd = sched_issue[p].cmd;
      bank = sched_issue[p].bank;
      target = history_d[bank];
      now = (cycle_q << PHASE_W) + clock_t'(p);
      if (valid && fifo_command(cmd)) begin
        owner_bad[p] = (32'(sched_issue[p].req) >= NUM_REQ_P)
            || !cfg_part[sched_issue[p].req][bank];
      end
      if (valid && (cmd == CMD_ACT)) begin
        act_bad[p] = target.open ||
            early(target.pre_seen, target.pre, clock_t'(cfg_timing.t_rp), now) ||
            early(target.act_seen, target.act, clock_t'(cfg_timing.t_rc), now) ||
            early(target.ref_seen, target.refresh, clock_t'(cfg_timing.t_rfc), now);
        history_d[bank].act_seen = 1'b1;
        history_d[bank].act = now;
        history_d[bank].open = 1'b1;
      end
      if (valid && ((cmd == CMD_RD) || (cmd == CMD_WR))) begin
        col_bad[p] = !target.open ||
            early(target.act_seen, target.act, clock_t'(cfg_timing.t_rcd), now);
        if (cmd == CMD_RD) begin
          history_d[bank].rd_seen = 1'b1;
          history_d[bank].rd = now;
        end else begin
          history_d[bank].wr_seen = 1'b1;
          history_d[bank].wr = now;
        end
      end
      if (valid && (cmd == CMD_PRE)) begin
        pre_bad[p] = !target.open || pre_early(
          target.act_seen,
          target.act,
          target.rd_seen,
          target.rd,
          target.wr_seen,
          target.wr,
          now,
          ras_gap,
          rtp_gap,
          wr_gap
        );
        history_d[bank].pre_seen = 1'b1;
        history_d[bank].pre = now;
        history_d[bank].open = 1'b0;
      end
      if (valid && (cmd == CMD_PREA)) begin
        for (int unsigned b = 0; b < NUM_BANK; b++) begin
          pre_bad[p] = pre_bad[p] || pre_early(
            history_d[b].act_seen,
            history_d[b].act,
            history_d[b].rd_seen,
            history_d[b].rd,
            history_d[b].wr_seen,
            history_d[b].wr,
            now,
            ras_gap,
            rtp_gap,
            wr_gap
          );
          history_d[b].pre_seen = 1'b1;
          history_d[b].pre = now;
          history_d[b].open = 1'b0;
        end
      end
      if (valid && (cmd == CMD_REF)) begin
        for (int unsigned b = 0; b < NUM_BANK; b++) begin
          ref_bad[p] = ref_bad[p] || history_d[b].open ||
              early(history_d[b].pre_seen, history_d[b].pre, clock_t'(cfg_timing.t_rp), now);
          history_d[b].ref_seen = 1'b1;
          history_d[b].refresh = now;
        end
      end
    end
    if (regs_sched_init_start) begin
      history_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= history_d;
    end
  end

  // one command per requestor between entry and DFI
  always_comb begin
    own_issue = '0;
    own_twice = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        if (sched_issue[p].valid && fifo_command(
                sched_issue[p].cmd
            ) && (32'(sched_issue[p].req) == r)) begin
          own_twice[r] = own_twice[r] || own_issue[r];
          own_issue[r] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        if (gen_arb_slot[r].enter) begin
          held_q[r] <= 1'b1;
        end else if (own_issue[r] || gen_arb_withdraw[r]) begin
          held_q[r] <= 1'b0;
        end
      end
    end
  end

  // refresh commands and row commands on the issue bus
  always_comb begin
    ref_on_bus = 1'b0;
    row_on_bus = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (sched_issue[p].valid && (sched_issue[p].cmd == CMD_REF)) begin
        ref_on_bus = 1'b1;
      end
      if (sched_issue[p].valid && ((sched_issue[p].cmd == CMD_ACT) || (sched_issue[p].cmd == CMD_PRE)))
      begin
        row_on_bus = 1'b1;
      end
    end
  end

  // Count refreshes from their due cycle until their REF is on DFI. The early
  // pulse comes a cycle ahead, and initialization drops every refresh.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_count_q <= '0;
    end else if (regs_sched_init_start) begin
      due_count_q <= '0;
    end else if (ref_gen_due_early && !(ref_on_bus && (due_count_q != '0))) begin
      due_count_q <= due_count_q + 1'b1;
    end else if (!ref_gen_due_early && ref_on_bus && (due_count_q != '0)) begin
      due_count_q <= due_count_q - 1'b1;
    end
  end

  a_no_row_in_hold :
  assert property (@(posedge clk) disable iff (!checks_on) (due_count_q == '0) || !row_on_bus);

  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_req
    a_enter_free :
    assert property (@(posedge clk) disable iff (!checks_on)
        !gen_arb_slot[r].enter || (!arb_gen_busy[r] && !held_q[r]));

    a_issue_entered :
    assert property (@(posedge clk) disable iff (!checks_on) !own_issue[r] || held_q[r]);

    a_issue_once :
    assert property (@(posedge clk) disable iff (!checks_on) !own_twice[r]);

    a_withdraw_held :
    assert property (@(posedge clk) disable iff (!checks_on) !gen_arb_withdraw[r] || held_q[r]);
  end

  // ownership and bank timing of every command on DFI
  a_owned_bank :
  assert property (@(posedge clk) disable iff (!checks_on) owner_bad == '0);

  a_act_timing :
  assert property (@(posedge clk) disable iff (!checks_on) (settle_q != '0) || (act_bad == '0));

  a_col_timing :
  assert property (@(posedge clk) disable iff (!checks_on) (settle_q != '0) || (col_bad == '0));

  a_pre_timing :
  assert property (@(posedge clk) disable iff (!checks_on) (settle_q != '0) || (pre_bad == '0));

  a_ref_timing :
  assert property (@(posedge clk) disable iff (!checks_on) (settle_q != '0) || (ref_bad == '0));

endmodule

bind bfy_sched bfy_sched_sva #(.NUM_REQ_P(NUM_REQ_P)) u_bfy_sched_sva (.*);
