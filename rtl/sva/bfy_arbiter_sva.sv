// Checker for bfy_arbiter

module bfy_arbiter_sva
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ,
    parameter int unsigned NUM_BG_P  = NUM_BG
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input bfy_slot_t  [NUM_REQ_P-1:0]                gen_arb_slot,
    input logic       [NUM_REQ_P-1:0]                gen_arb_withdraw,
    input logic       [NUM_REQ_P-1:0]                arb_gen_busy,
    input logic                                      ref_arb_own,
    // Only valid and phase are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_maint_t                                ref_arb_maint,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_act_ok,
    input logic       [ NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_rd_ok,
    input logic       [ NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_wr_ok,
    input bfy_issue_t [NUM_PHASE-1:0]                arb_rank_place,
    input bfy_issue_t [NUM_PHASE-1:0]                sched_issue,
    input logic       [NUM_PHASE-1:0]                dfi_act_n,
    input logic       [NUM_PHASE-1:0]                dfi_cs_n,
    input logic       [NUM_PHASE-1:0]                take_act,
    input logic       [NUM_PHASE-1:0]                take_rdwr,
    input logic       [NUM_PHASE-1:0]                take_pre,
    input logic                                      act_before_rdwr,
    input logic                                      pre_before_act,
    input logic                                      pre_before_rdwr
);

  // The checker keeps its own slot copy and entry stamps instead of reading
  // the age matrix, so same-type order is checked against a second model.
  localparam int unsigned STAMP_W = 40;

  localparam int unsigned NUM_TAKER = 4;

  typedef logic [STAMP_W-1:0] stamp_t;

  logic [STAMP_W-PHASE_W-1:0] cycle_q;
  logic [NUM_REQ_P-1:0] held_q;
  bfy_cmd_e [NUM_REQ_P-1:0] held_cmd_q;
  logic [NUM_REQ_P-1:0][BANK_W-1:0] held_bank_q;
  stamp_t [NUM_REQ_P-1:0] held_stamp_q;

  logic [NUM_REQ_P-1:0] live;
  bfy_cmd_e [NUM_REQ_P-1:0] live_cmd;
  logic [NUM_REQ_P-1:0][BANK_W-1:0] live_bank;
  stamp_t [NUM_REQ_P-1:0] live_stamp;
  logic [NUM_PHASE-1:0] maint_here;
  logic [NUM_PHASE-1:0] fifo_here;
  logic [NUM_PHASE-1:0] from_live;
  logic [NUM_PHASE-1:0] matches_slot;
  logic [NUM_PHASE-1:0] oldest_of_kind;
  logic [NUM_PHASE-1:0] after_entry;
  logic [NUM_PHASE-1:0] rank_allows;
  logic [NUM_REQ_P-1:0] placed_req;
  bfy_issue_t [NUM_PHASE-1:0] place_q;
  logic started_q;
  logic [NUM_PHASE-1:0][NUM_TAKER-1:0] phase_taker;

  function automatic logic one_phase(input logic [NUM_PHASE-1:0] phases);
    return (phases & (phases - 1'b1)) == '0;
  endfunction

  function automatic logic one_taker(input logic [NUM_TAKER-1:0] takers);
    return (takers & (takers - 1'b1)) == '0;
  endfunction

  function automatic logic is_rdwr(input bfy_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  // slots as the checker sees them this cycle
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      live[r] = (held_q[r] || gen_arb_slot[r].enter) && !gen_arb_withdraw[r];
      if (gen_arb_slot[r].enter) begin
        live_cmd[r]   = gen_arb_slot[r].cmd;
        live_bank[r]  = gen_arb_slot[r].bank;
        live_stamp[r] = {cycle_q, gen_arb_slot[r].enter_phase};
      end else begin
        live_cmd[r]   = held_cmd_q[r];
        live_bank[r]  = held_bank_q[r];
        live_stamp[r] = held_stamp_q[r];
      end
    end
  end

  // judge every FIFO command placed this cycle
  always_comb begin
    placed_req = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      int unsigned req;
      int unsigned group;
      req = 32'(arb_rank_place[p].req);
      group = 32'(arb_rank_place[p].bank[BANK_W-1:BA_W]);
      maint_here[p] = ref_arb_maint.valid && (ref_arb_maint.phase == PHASE_W'(p));
      fifo_here[p] = arb_rank_place[p].valid && !maint_here[p];
      from_live[p] = 1'b1;
      matches_slot[p] = 1'b1;
      oldest_of_kind[p] = 1'b1;
      after_entry[p] = 1'b1;
      rank_allows[p] = 1'b1;
      if (fifo_here[p]) begin
        from_live[p] = (req < NUM_REQ_P) && live[req];
        if (from_live[p]) begin
          placed_req[req] = 1'b1;
          matches_slot[p] = (arb_rank_place[p].cmd == live_cmd[req]) &&
              (arb_rank_place[p].bank == live_bank[req]);
          after_entry[p] = !gen_arb_slot[req].enter ||
              (PHASE_W'(p) >= gen_arb_slot[req].enter_phase);
          for (int unsigned other = 0; other < NUM_REQ_P; other++) begin
            if (live[other] && (other != req) &&
                ((live_stamp[other] < live_stamp[req]) ||
                 ((live_stamp[other] == live_stamp[req]) && (other < req)))) begin
              if ((live_cmd[req] == CMD_ACT) && (live_cmd[other] == CMD_ACT)) begin
                oldest_of_kind[p] = 1'b0;
              end
              if (is_rdwr(live_cmd[req]) && is_rdwr(live_cmd[other])) begin
                oldest_of_kind[p] = 1'b0;
              end
            end
          end
        end
        if (group < NUM_BG_P) begin
          if (arb_rank_place[p].cmd == CMD_ACT) begin
            rank_allows[p] = rank_arb_act_ok[group][p];
          end else if (arb_rank_place[p].cmd == CMD_RD) begin
            rank_allows[p] = rank_arb_rd_ok[group][p];
          end else if (arb_rank_place[p].cmd == CMD_WR) begin
            rank_allows[p] = rank_arb_wr_ok[group][p];
          end
        end else begin
          rank_allows[p] = 1'b0;
        end
      end
    end
  end

  // follow entries, placements and withdrawals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
      started_q <= 1'b0;
      place_q <= '0;
      held_q <= '0;
      held_cmd_q <= '{default: CMD_NOP};
      held_bank_q <= '0;
      held_stamp_q <= '0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      started_q <= 1'b1;
      place_q   <= arb_rank_place;
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        held_q[r] <= live[r] && !placed_req[r];
        if (gen_arb_slot[r].enter) begin
          held_cmd_q[r]   <= live_cmd[r];
          held_bank_q[r]  <= live_bank[r];
          held_stamp_q[r] <= live_stamp[r];
        end
      end
    end
  end

  // generators enter only into a free slot, with a bank group that exists
  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_req
    a_enter_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !gen_arb_slot[r].enter || !arb_gen_busy[r]);

    a_enter_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        !gen_arb_slot[r].enter || (32'(gen_arb_slot[r].bank[BANK_W-1:BA_W]) < NUM_BG_P));
  end

  // busy is exactly the checker's own occupancy
  a_busy_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) arb_gen_busy == held_q);

  for (genvar p = 0; p < NUM_PHASE; p++) begin : g_phase
    assign phase_taker[p] = {take_act[p], take_rdwr[p], take_pre[p], maint_here[p]};

    // one command per DFI clock
    a_one_per_clock :
    assert property (@(posedge clk) disable iff (!rst_n) one_taker(phase_taker[p]));

    // no command from an empty slot
    a_from_live_slot :
    assert property (@(posedge clk) disable iff (!rst_n) from_live[p] && matches_slot[p]);

    // no ACT past an older ACT, no RD or WR past an older RD or WR
    a_same_kind_order :
    assert property (@(posedge clk) disable iff (!rst_n) oldest_of_kind[p]);

    // not before the entry phase
    a_after_entry :
    assert property (@(posedge clk) disable iff (!rst_n) after_entry[p]);

    // only where the rank vector allows
    a_rank_allows :
    assert property (@(posedge clk) disable iff (!rst_n) rank_allows[p]);

    // no FIFO command while the refresh engine owns the bus
    a_own_blocks_fifo :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_arb_own || !fifo_here[p]);

    // the DFI pins carry the issue bus
    a_pins_follow_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dfi_cs_n[p] == !sched_issue[p].valid) &&
        (dfi_act_n[p] == !(sched_issue[p].valid && (sched_issue[p].cmd == CMD_ACT))));
  end

  // at most one ACT, one RD or WR and one PRE per cycle
  a_one_act :
  assert property (@(posedge clk) disable iff (!rst_n) one_phase(take_act));

  a_one_rdwr :
  assert property (@(posedge clk) disable iff (!rst_n) one_phase(take_rdwr));

  a_one_pre :
  assert property (@(posedge clk) disable iff (!rst_n) one_phase(take_pre));

  // the placement table never sees a cyclic age code
  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({act_before_rdwr, pre_before_act, pre_before_rdwr} != 3'b110) &&
      ({act_before_rdwr, pre_before_act, pre_before_rdwr} != 3'b001));

  // maintenance only while the refresh engine owns the bus
  a_maint_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_arb_maint.valid || ref_arb_own);

  // the issue bus is the placement of the previous cycle
  a_issue_registered :
  assert property (@(posedge clk) disable iff (!rst_n) !started_q || (sched_issue == place_q));

endmodule

bind bfy_arbiter bfy_arbiter_sva #(
    .NUM_REQ_P(NUM_REQ_P),
    .NUM_BG_P (NUM_BG_P)
) u_bfy_arbiter_sva (
    .take_act (take.act),
    .take_rdwr(take.rdwr),
    .take_pre (take.pre),
    .*
);
