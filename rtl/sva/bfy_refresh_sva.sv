// Checker for bfy_refresh

module bfy_refresh_sva
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ,
    localparam int unsigned OWED_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    // Only the sequence and refresh parameters of the timing struct are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_timing_t                 cfg_timing,
    input bfy_issue_t  [NUM_PHASE-1:0] sched_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        cfg_train_en,
    input logic                        regs_sched_init_start,
    input logic                        regs_sched_reseq_start,
    input logic        [NUM_REQ_P-1:0] gen_ref_busy,
    input logic                        ref_gen_pending,
    input logic                        ref_gen_due_early,
    input logic                        ref_gen_owed,
    input logic                        due_fire_q,
    input logic                        ref_placed,
    input logic        [   OWED_W-1:0] owed_q,
    input logic                        ref_arb_own,
    input bfy_maint_t                  ref_arb_maint,
    input logic                        sched_regs_init_done,
    input logic                        sched_regs_init_busy,
    input logic                        sched_regs_reseq_busy,
    input logic                        sched_mon_ref_done,
    input logic        [NUM_PHASE-1:0] dfi_cke,
    input logic        [NUM_PHASE-1:0] dfi_odt,
    input logic        [NUM_PHASE-1:0] dfi_reset_n
);

  localparam int unsigned CYCLE_W = 32;
  localparam int unsigned CLOCK_W = CYCLE_W + 2;
  localparam int unsigned COUNT_W = 3;
  localparam logic [COUNT_W-1:0] ALL_MRS = COUNT_W'(NUM_MR);
  localparam logic [BANK_W-1:0] MR6_CODE = BANK_W'(3'd6);
  localparam logic [OWED_W-1:0] QUEUE_FULL = OWED_W'(2);

  // absolute cycle, independent of the design's own timers
  logic [CYCLE_W-1:0] cycle_q;

  // last maintenance command and the milestones of a sequence
  logic last_valid_q;
  bfy_cmd_e last_cmd_q;
  logic [CYCLE_W-1:0] last_cycle_q;
  logic ref_in_period_q;
  logic [CYCLE_W-1:0] ref_cycle_q;
  logic [COUNT_W-1:0] init_mrs_q;
  logic init_zqcl_q;
  logic [CYCLE_W-1:0] zqcl_cycle_q;
  logic [CYCLE_W-1:0] mr0_cycle_q;
  logic skip_mr6_q;

  logic prev_maint_valid_q;
  bfy_cmd_e prev_maint_cmd_q;
  logic prev_own_q;
  logic prev_pending_q;
  logic prev_due_early_q;
  logic prev_init_done_q;
  logic prev_reseq_busy_q;
  logic prev_init_start_q;
  logic init_done_rose;
  logic reseq_ended;
  logic pending_fell;
  logic pending_rose;
  logic own_fell;
  logic [BANK_W-1:0] expected_mrs_code;
  logic maint_mrs;
  logic maint_zqcl;
  logic maint_prea;
  logic maint_ref;
  logic [CLOCK_W-1:0] gap_clocks;
  logic [CLOCK_W-1:0] since_ref_clocks;
  logic [CLOCK_W-1:0] since_last_clocks;
  logic [CLOCK_W-1:0] since_zqcl_clocks;
  logic [CLOCK_W-1:0] since_mr0_clocks;

  function automatic logic [BANK_W-1:0] init_mrs_code(input logic [COUNT_W-1:0] index);
    case (index)
      3'd0: return BANK_W'(3'd3);
      3'd1: return BANK_W'(3'd6);
      3'd2: return BANK_W'(3'd5);
      3'd3: return BANK_W'(3'd4);
      3'd4: return BANK_W'(3'd2);
      3'd5: return BANK_W'(3'd1);
      default: return BANK_W'(3'd0);
    endcase
  endfunction

  // Clocks between the DFI clock of a command placed in cycle x, 4 (x + 1),
  // and that of a command placed in this cycle.
  assign gap_clocks = {cycle_q - last_cycle_q, 2'b00};

  // Clocks between that command and phase 0 of this cycle.
  assign since_ref_clocks = {cycle_q - ref_cycle_q - 1'b1, 2'b00};
  assign since_last_clocks = {cycle_q - last_cycle_q - 1'b1, 2'b00};
  assign since_zqcl_clocks = {cycle_q - zqcl_cycle_q - 1'b1, 2'b00};
  assign since_mr0_clocks = {cycle_q - mr0_cycle_q - 1'b1, 2'b00};

  assign maint_mrs = ref_arb_maint.valid && (ref_arb_maint.cmd == CMD_MRS);
  assign maint_zqcl = ref_arb_maint.valid && (ref_arb_maint.cmd == CMD_ZQCL);
  assign maint_prea = ref_arb_maint.valid && (ref_arb_maint.cmd == CMD_PREA);
  assign maint_ref = ref_arb_maint.valid && (ref_arb_maint.cmd == CMD_REF);

  assign expected_mrs_code = init_mrs_code(init_mrs_q);

  // Initialization drops a pending refresh and a reconfiguration at once.
  assign init_done_rose = sched_regs_init_done && !prev_init_done_q;
  assign reseq_ended = prev_reseq_busy_q && !sched_regs_reseq_busy && !prev_init_start_q;
  assign pending_fell = prev_pending_q && !ref_gen_pending && !prev_init_start_q;
  assign pending_rose = ref_gen_pending && !prev_pending_q;
  assign own_fell = prev_own_q && !ref_arb_own;

  // keep the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_maint_valid_q <= 1'b0;
      prev_maint_cmd_q <= CMD_NOP;
      prev_own_q <= 1'b1;
      prev_pending_q <= 1'b0;
      prev_due_early_q <= 1'b0;
      prev_init_done_q <= 1'b0;
      prev_reseq_busy_q <= 1'b0;
      prev_init_start_q <= 1'b0;
    end else begin
      prev_maint_valid_q <= ref_arb_maint.valid;
      prev_maint_cmd_q <= ref_arb_maint.cmd;
      prev_own_q <= ref_arb_own;
      prev_pending_q <= ref_gen_pending;
      prev_due_early_q <= ref_gen_due_early;
      prev_init_done_q <= sched_regs_init_done;
      prev_reseq_busy_q <= sched_regs_reseq_busy;
      prev_init_start_q <= regs_sched_init_start;
    end
  end

  // count cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // stamp every maintenance command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_cmd_q   <= CMD_NOP;
      last_cycle_q <= '0;
    end else if (regs_sched_init_start) begin
      last_valid_q <= 1'b0;
    end else if (ref_arb_maint.valid) begin
      last_valid_q <= 1'b1;
      last_cmd_q   <= ref_arb_maint.cmd;
      last_cycle_q <= cycle_q;
    end
  end

  // stamp the REF of the current pending period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_in_period_q <= 1'b0;
      ref_cycle_q <= '0;
    end else if (maint_ref) begin
      ref_in_period_q <= 1'b1;
      ref_cycle_q <= cycle_q;
    end else if (pending_rose || regs_sched_init_start) begin
      ref_in_period_q <= 1'b0;
    end
  end

  // follow the initialization sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_mrs_q   <= '0;
      init_zqcl_q  <= 1'b0;
      zqcl_cycle_q <= '0;
      mr0_cycle_q  <= '0;
    end else if (regs_sched_init_start) begin
      init_mrs_q  <= '0;
      init_zqcl_q <= 1'b0;
    end else if (sched_regs_init_busy) begin
      if (maint_mrs) begin
        init_mrs_q <= init_mrs_q + 1'b1;
        if (ref_arb_maint.bank == '0) begin
          mr0_cycle_q <= cycle_q;
        end
      end
      if (maint_zqcl) begin
        init_zqcl_q  <= 1'b1;
        zqcl_cycle_q <= cycle_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_mr6_q <= 1'b0;
    end else if (regs_sched_reseq_start && !sched_regs_reseq_busy) begin
      skip_mr6_q <= cfg_train_en;
    end
  end

  // commands only while owning the bus, at phase 0
  a_maint_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ref_arb_maint.valid |-> ref_arb_own);

  a_maint_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_arb_maint.valid |-> ref_arb_maint.phase == '0);

  a_maint_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_arb_maint.valid |-> maint_mrs || maint_zqcl || maint_prea || maint_ref);

  a_maint_cke :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_arb_maint.valid |-> (&dfi_cke) && (&dfi_reset_n));

  // placed maintenance reaches the issue bus, and nothing else while owned
  a_maint_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_maint_valid_q |-> sched_issue[0].valid && (sched_issue[0].cmd == prev_maint_cmd_q));

  for (genvar p = 0; p < NUM_PHASE; p++) begin : g_phase
    a_owned_bus_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_issue[p].valid && prev_own_q
        |-> sched_issue[p].cmd inside {CMD_MRS, CMD_ZQCL, CMD_PREA, CMD_REF});

    // CKE low while DRAM reset is asserted
    a_cke_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) !dfi_reset_n[p] |-> !dfi_cke[p]);
  end

  a_odt_low :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_odt == '0);

  // MRS order at initialization
  a_init_mrs_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_mrs && sched_regs_init_busy
      |-> (init_mrs_q < ALL_MRS) && (ref_arb_maint.bank == expected_mrs_code));

  a_init_zqcl :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_zqcl |-> sched_regs_init_busy && (init_mrs_q == ALL_MRS) && !init_zqcl_q);

  a_init_done_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done_rose |-> init_zqcl_q && (since_zqcl_clocks >= CLOCK_W'(cfg_timing.t_zqinit))
      && (since_mr0_clocks >= CLOCK_W'(cfg_timing.t_dllk)));

  a_init_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(sched_regs_init_done && sched_regs_init_busy));

  // replay clears DLL reset and leaves MR6 to training
  a_replay_dll :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_mrs && !sched_regs_init_busy && (ref_arb_maint.bank == '0)
      |-> !ref_arb_maint.mr_value[MR0_DLL_RESET_BIT]);

  a_replay_mr6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_mrs && sched_regs_reseq_busy && skip_mr6_q |-> ref_arb_maint.bank != MR6_CODE);

  // command spacing
  a_mrd :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_mrs && last_valid_q && (last_cmd_q == CMD_MRS)
      |-> gap_clocks >= CLOCK_W'(cfg_timing.t_mrd));

  a_mod_zqcl :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_zqcl |-> last_valid_q && (last_cmd_q == CMD_MRS)
      && (gap_clocks >= CLOCK_W'(cfg_timing.t_mod)));

  a_mod_replay_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      reseq_ended && (last_cmd_q == CMD_MRS) |-> since_last_clocks >= CLOCK_W'(cfg_timing.t_mod));

  a_rp_replay_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      reseq_ended && (last_cmd_q == CMD_PREA) |-> since_last_clocks >= CLOCK_W'(cfg_timing.t_rp));

  a_rp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_ref || maint_mrs) && last_valid_q && (last_cmd_q == CMD_PREA)
      |-> gap_clocks >= CLOCK_W'(cfg_timing.t_rp));

  a_rfc :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_arb_maint.valid && last_valid_q && (last_cmd_q == CMD_REF)
      |-> gap_clocks >= CLOCK_W'(cfg_timing.t_rfc));

  // REF follows its PREA, inside a pending period, with no pre-due access left
  a_ref_after_prea :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ref |-> last_valid_q && (last_cmd_q == CMD_PREA));

  a_ref_pending :
  assert property (@(posedge clk) disable iff (!rst_n) maint_ref |-> ref_gen_pending);

  a_ref_no_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (maint_ref || maint_prea) |-> gen_ref_busy == '0);

  a_ref_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_mon_ref_done |-> prev_maint_valid_q && (prev_maint_cmd_q == CMD_REF));

  // the bus goes back no earlier than a FIFO command can land at REF + tRFC
  a_own_release_rfc :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_fell && ref_in_period_q && (last_cmd_q == CMD_REF)
      |-> since_ref_clocks + CLOCK_W'(2 * NUM_PHASE - 1) >= CLOCK_W'(cfg_timing.t_rfc));

  // pending rises in the cycle after an early due pulse and clears only tRFC after its REF
  a_due_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_rose || prev_due_early_q);

  a_due_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(prev_due_early_q && !prev_init_start_q) || (ref_gen_pending && ref_gen_owed));

  a_owed_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_gen_owed || ref_gen_pending);

  // one refresh in service and at most one queued behind it
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(due_fire_q && !ref_placed) || (owed_q != QUEUE_FULL));

  a_pending_rfc :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_fell |-> ref_in_period_q && (since_ref_clocks >= CLOCK_W'(cfg_timing.t_rfc)));

endmodule

bind bfy_refresh bfy_refresh_sva #(.NUM_REQ_P(NUM_REQ_P)) u_bfy_refresh_sva (.*);
