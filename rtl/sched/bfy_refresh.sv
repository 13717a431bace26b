// Refresh and initialization engine

module bfy_refresh
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P  = NUM_REQ,
    parameter int unsigned NUM_BANK_P = NUM_BANK
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Only the sequence and refresh parameters of the timing struct are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bfy_timing_t                             cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     NUM_MR-1:0][MR_W-1:0] cfg_mr,
    input  logic                                    cfg_train_en,
    input  logic                                    regs_sched_init_start,
    input  logic                                    regs_sched_reseq_start,
    input  logic                                    regs_sched_reseq_mrs,
    input  bfy_issue_t  [  NUM_PHASE-1:0]           sched_issue,
    input  logic        [  NUM_REQ_P-1:0]           gen_ref_busy,
    input  logic        [ NUM_BANK_P-1:0]           bank_ref_pre_ok,
    output logic                                    ref_gen_pending,
    output logic                                    ref_gen_due_early,
    output logic                                    ref_gen_owed,
    output logic                                    ref_arb_own,
    output bfy_maint_t                              ref_arb_maint,
    output logic                                    sched_regs_init_done,
    output logic                                    sched_regs_init_busy,
    output logic                                    sched_regs_reseq_busy,
    output logic                                    sched_regs_ref_pending,
    output logic                                    sched_mon_ref_done,
    output logic        [REF_DELAY_W-1:0]           sched_mon_ref_delay,
    output logic        [  NUM_PHASE-1:0]           dfi_cke,
    output logic        [  NUM_PHASE-1:0]           dfi_odt,
    output logic        [  NUM_PHASE-1:0]           dfi_reset_n,
    output logic                                    dfi_init_start,
    input  logic                                    dfi_init_complete,
    output logic                                    dfi_train_start,
    input  logic                                    dfi_train_done
);

  localparam int unsigned STEP_W = 3;
  localparam int unsigned NUM_MRS_STEP = NUM_MR;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(NUM_MRS_STEP - 1);
  localparam logic [STEP_W-1:0] MR6_STEP = STEP_W'(1);
  localparam int unsigned OWED_W = 2;
  localparam logic [OWED_W-1:0] OWED_MAX = OWED_W'(2);
  localparam logic [T_LONG_W-1:0] CYCLE_CLOCKS = T_LONG_W'(NUM_PHASE);
  localparam logic [T_LONG_W-1:0] RELEASE_CLOCKS = T_LONG_W'(3 * NUM_PHASE - 1);
  localparam logic [T_REFI_W:0] REFI_STEP = (T_REFI_W + 1)'(NUM_PHASE);
  localparam logic [REF_DELAY_W-1:0] DELAY_MAX = '1;

  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_PHY_INIT   = 4'd1,
    ST_RESET_WAIT = 4'd2,
    ST_CKE_WAIT   = 4'd3,
    ST_MRS        = 4'd4,
    ST_ZQCL       = 4'd5,
    ST_ZQ_WAIT    = 4'd6,
    ST_TRAIN      = 4'd7,
    ST_RUN        = 4'd8,
    ST_DRAIN      = 4'd9,
    ST_PREA       = 4'd10,
    ST_REF        = 4'd11,
    ST_RFC_WAIT   = 4'd12,
    ST_RESEQ_END  = 4'd13
  } state_e;

  // sequencer
  state_e state_q;
  state_e state_d;
  logic [T_LONG_W-1:0] wait_q;
  logic [T_LONG_W-1:0] wait_d;
  logic wait_en;
  logic wait_done;
  logic [T_LONG_W-1:0] dllk_q;
  logic [T_LONG_W-1:0] dllk_d;
  logic dllk_en;
  logic dllk_done;
  logic [T_WAIT_W-1:0] power_q;
  logic [T_WAIT_W-1:0] power_d;
  logic power_en;
  logic power_done;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W-1:0] step_d;
  logic [STEP_W-1:0] step_next;
  logic [STEP_W-1:0] mr_index;
  logic replay_q;
  logic replay_d;
  logic prea_for_ref_q;
  logic prea_for_ref_d;
  logic all_banks_ready;
  logic no_gen_busy;

  // reconfiguration request
  logic reseq_busy_q;
  logic reseq_busy_d;
  logic reseq_mrs_q;
  logic reseq_skip_mr6_q;
  logic reseq_take;

  // registered outputs
  logic own_q;
  logic own_d;
  logic init_start_q;
  logic init_start_d;
  logic train_start_q;
  logic train_start_d;
  logic reset_n_q;
  logic reset_n_d;
  logic cke_q;
  logic cke_d;
  logic init_done_q;
  logic init_done_d;
  logic init_busy_q;
  logic init_busy_d;

  // refresh schedule and accounting
  logic [T_REFI_W:0] refi_q;
  logic [T_REFI_W:0] refi_d;
  logic refi_en;
  logic refi_load;
  logic [T_REFI_W:0] refi_next;
  logic due_fire_d;
  logic due_fire_q;
  logic ref_placed;
  logic [OWED_W-1:0] owed_q;
  logic [OWED_W-1:0] owed_d;
  logic pending_q;
  logic pending_d;
  logic [REF_DELAY_W-1:0] head_delay_q;
  logic [REF_DELAY_W-1:0] head_delay_d;
  logic [REF_DELAY_W-1:0] next_delay_q;
  logic [REF_DELAY_W-1:0] next_delay_d;
  logic delay_en;
  logic ref_on_dfi;
  logic [REF_DELAY_W-1:0] ref_delay_q;

  // MRS order MR3 MR6 MR5 MR4 MR2 MR1 MR0
  function automatic logic [STEP_W-1:0] mrs_register(input logic [STEP_W-1:0] step);
    logic [STEP_W-1:0] mr_num;
    case (step)
      3'd0: mr_num = 3'd3;
      3'd1: mr_num = 3'd6;
      3'd2: mr_num = 3'd5;
      3'd3: mr_num = 3'd4;
      3'd4: mr_num = 3'd2;
      3'd5: mr_num = 3'd1;
      default: mr_num = 3'd0;
    endcase
    return mr_num;
  endfunction

  function automatic logic [T_LONG_W-1:0] wait_step(input logic [T_LONG_W-1:0] remain);
    return (remain > CYCLE_CLOCKS) ? remain - CYCLE_CLOCKS : '0;
  endfunction

  function automatic logic [REF_DELAY_W-1:0] delay_step(input logic [REF_DELAY_W-1:0] delay);
    return (delay == DELAY_MAX) ? delay : delay + 1'b1;
  endfunction

  // A wait of W clocks started by an event in cycle x ends in the first cycle
  // c > x with 4 (c - x) >= W, so the next event is decided in cycle c - 1.
  assign wait_done = (wait_q <= CYCLE_CLOCKS);
  assign dllk_done = (dllk_q <= CYCLE_CLOCKS);
  assign power_done = (power_q <= T_WAIT_W'(1'b1));

  assign all_banks_ready = &bank_ref_pre_ok;
  assign no_gen_busy = (gen_ref_busy == '0);
  assign mr_index = mrs_register(step_q);

  // skip MR6 in a replay while training owns it
  assign step_next = (replay_q && reseq_skip_mr6_q && (step_q == (MR6_STEP - 1'b1)))
      ? step_q + STEP_W'(2'd2) : step_q + 1'b1;

  // sequencer steps and maintenance commands
  always_comb begin
    state_d = state_q;
    wait_d = wait_step(wait_q);
    wait_en = (wait_q != '0);
    dllk_d = wait_step(dllk_q);
    dllk_en = (dllk_q != '0);
    power_d = (power_q != '0) ? power_q - 1'b1 : '0;
    power_en = (power_q != '0);
    step_d = step_q;
    replay_d = replay_q;
    prea_for_ref_d = prea_for_ref_q;
    own_d = own_q;
    init_start_d = init_start_q;
    train_start_d = train_start_q;
    reset_n_d = reset_n_q;
    cke_d = cke_q;
    init_done_d = init_done_q;
    init_busy_d = init_busy_q;
    reseq_busy_d = reseq_busy_q;
    refi_load = 1'b0;
    ref_placed = 1'b0;
    ref_arb_maint = '0;

    case (state_q)
      ST_PHY_INIT: begin
        if (dfi_init_complete) begin
          init_start_d = 1'b0;
          power_d = cfg_timing.t_reset_cyc;
          power_en = 1'b1;
          state_d = ST_RESET_WAIT;
        end
      end

      ST_RESET_WAIT: begin
        if (power_done) begin
          reset_n_d = 1'b1;
          power_d   = cfg_timing.t_cke_cyc;
          power_en  = 1'b1;
          state_d   = ST_CKE_WAIT;
        end
      end

      ST_CKE_WAIT: begin
        if (power_done) begin
          cke_d = 1'b1;
          wait_d = cfg_timing.t_xpr;
          wait_en = 1'b1;
          step_d = '0;
          replay_d = 1'b0;
          state_d = ST_MRS;
        end
      end

      ST_MRS: begin
        if (wait_done) begin
          ref_arb_maint.valid = 1'b1;
          ref_arb_maint.cmd = CMD_MRS;
          ref_arb_maint.bank = BANK_W'(mr_index);
          ref_arb_maint.mr_value = cfg_mr[mr_index];
          if (replay_q && (mr_index == '0)) begin
            ref_arb_maint.mr_value[MR0_DLL_RESET_BIT] = 1'b0;
          end
          wait_en = 1'b1;
          if (step_q == LAST_STEP) begin
            wait_d  = T_LONG_W'(cfg_timing.t_mod);
            state_d = replay_q ? ST_RESEQ_END : ST_ZQCL;
          end else begin
            wait_d = T_LONG_W'(cfg_timing.t_mrd);
            step_d = step_next;
          end
        end
      end

      ST_ZQCL: begin
        if (wait_done) begin
          ref_arb_maint.valid = 1'b1;
          ref_arb_maint.cmd = CMD_ZQCL;
          wait_d = cfg_timing.t_zqinit;
          wait_en = 1'b1;
          state_d = ST_ZQ_WAIT;
        end
      end

      ST_ZQ_WAIT: begin
        if (wait_done && dllk_done) begin
          if (cfg_train_en) begin
            train_start_d = 1'b1;
            state_d = ST_TRAIN;
          end else begin
            init_done_d = 1'b1;
            init_busy_d = 1'b0;
            own_d = 1'b0;
            refi_load = 1'b1;
            state_d = ST_RUN;
          end
        end
      end

      ST_TRAIN: begin
        if (dfi_train_done) begin
          train_start_d = 1'b0;
          init_done_d = 1'b1;
          init_busy_d = 1'b0;
          own_d = 1'b0;
          refi_load = 1'b1;
          state_d = ST_RUN;
        end
      end

      ST_RUN: begin
        if ((owed_q != '0) || due_fire_q) begin
          prea_for_ref_d = 1'b1;
          state_d = ST_DRAIN;
        end else if (reseq_busy_q) begin
          prea_for_ref_d = 1'b0;
          state_d = ST_DRAIN;
        end
      end

      // The drain starts in the due cycle. The generators raise their busy
      // flags with the owed flag in that cycle, so this first sample is valid.
      ST_DRAIN: begin
        if (no_gen_busy) begin
          own_d   = 1'b1;
          state_d = ST_PREA;
        end
      end

      // The wait still runs only when a refresh fell due in the tRFC wait of
      // the previous one, and its PREA waits for the end of tRFC.
      ST_PREA: begin
        if (all_banks_ready && wait_done) begin
          ref_arb_maint.valid = 1'b1;
          ref_arb_maint.cmd = CMD_PREA;
          wait_d = T_LONG_W'(cfg_timing.t_rp);
          wait_en = 1'b1;
          if (prea_for_ref_q) begin
            state_d = ST_REF;
          end else if (reseq_mrs_q) begin
            step_d   = '0;
            replay_d = 1'b1;
            state_d  = ST_MRS;
          end else begin
            state_d = ST_RESEQ_END;
          end
        end
      end

      ST_REF: begin
        if (wait_done) begin
          ref_arb_maint.valid = 1'b1;
          ref_arb_maint.cmd = CMD_REF;
          ref_placed = 1'b1;
          wait_d = cfg_timing.t_rfc;
          wait_en = 1'b1;
          state_d = ST_RFC_WAIT;
        end
      end

      // Give the bus back as soon as a command placed in the next cycle can
      // land at or after REF + tRFC. Every bank is idle, so only an ACT can
      // follow, and the bank timers hold it to REF + tRFC at its phase. A
      // refresh already owed keeps the bus and places its PREA at REF + tRFC,
      // and one that falls due now drains first, as from the run state.
      ST_RFC_WAIT: begin
        if (owed_q != '0) begin
          if (wait_done && all_banks_ready && no_gen_busy) begin
            ref_arb_maint.valid = 1'b1;
            ref_arb_maint.cmd = CMD_PREA;
            wait_d = T_LONG_W'(cfg_timing.t_rp);
            wait_en = 1'b1;
            state_d = ST_REF;
          end
        end else begin
          if (wait_q <= RELEASE_CLOCKS) begin
            own_d = 1'b0;
          end
          if (due_fire_q) begin
            state_d = ST_DRAIN;
          end else if (wait_done) begin
            state_d = ST_RUN;
          end
        end
      end

      ST_RESEQ_END: begin
        if (wait_done) begin
          reseq_busy_d = 1'b0;
          own_d = 1'b0;
          state_d = ST_RUN;
        end
      end

      ST_IDLE: begin
      end

      default: begin
      end
    endcase

    // Initialization restarts the whole engine from any state, and drops any
    // refresh in progress, because the DRAM is reset again.
    if (regs_sched_init_start) begin
      state_d = ST_PHY_INIT;
      own_d = 1'b1;
      init_start_d = 1'b1;
      train_start_d = 1'b0;
      reset_n_d = 1'b0;
      cke_d = 1'b0;
      init_done_d = 1'b0;
      init_busy_d = 1'b1;
      reseq_busy_d = 1'b0;
      wait_d = '0;
      wait_en = 1'b1;
      power_d = '0;
      power_en = 1'b1;
      step_d = '0;
      replay_d = 1'b0;
    end

    // start tDLLK at the MRS to MR0 of an initialization
    if (ref_arb_maint.valid && (ref_arb_maint.cmd == CMD_MRS) && !replay_q && (mr_index == '0))
    begin
      dllk_d  = cfg_timing.t_dllk;
      dllk_en = 1'b1;
    end
  end

  // take a reconfiguration request after initialization
  assign reseq_take = regs_sched_reseq_start && init_done_q && !reseq_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= '0;
      replay_q <= 1'b0;
      prea_for_ref_q <= 1'b0;
      own_q <= 1'b1;
      init_start_q <= 1'b0;
      train_start_q <= 1'b0;
      reset_n_q <= 1'b0;
      cke_q <= 1'b0;
      init_done_q <= 1'b0;
      init_busy_q <= 1'b0;
    end else begin
      state_q <= state_d;
      step_q <= step_d;
      replay_q <= replay_d;
      prea_for_ref_q <= prea_for_ref_d;
      own_q <= own_d;
      init_start_q <= init_start_d;
      train_start_q <= train_start_d;
      reset_n_q <= reset_n_d;
      cke_q <= cke_d;
      init_done_q <= init_done_d;
      init_busy_q <= init_busy_d;
    end
  end

  // step timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (wait_en) begin
      wait_q <= wait_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dllk_q <= '0;
    end else if (dllk_en) begin
      dllk_q <= dllk_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= '0;
    end else if (power_en) begin
      power_q <= power_d;
    end
  end

  // reconfiguration request and its options
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseq_busy_q <= 1'b0;
    end else begin
      reseq_busy_q <= reseq_busy_d || reseq_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseq_mrs_q <= 1'b0;
      reseq_skip_mr6_q <= 1'b0;
    end else if (reseq_take) begin
      reseq_mrs_q <= regs_sched_reseq_mrs;
      reseq_skip_mr6_q <= cfg_train_en;
    end
  end

  // Refresh k falls due in the first cycle c with 4 c >= 4 T0 + k tREFI. The
  // counter holds the clocks left to the next due and never restarts at a REF.
  always_comb begin
    refi_en = refi_load || init_done_q;
    if (refi_load) begin
      refi_d = (T_REFI_W + 1)'(cfg_timing.t_refi);
    end else if (due_fire_q) begin
      refi_d = refi_q + (T_REFI_W + 1)'(cfg_timing.t_refi) - REFI_STEP;
    end else begin
      refi_d = refi_q - REFI_STEP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refi_q <= '0;
    end else if (refi_en) begin
      refi_q <= refi_d;
    end
  end

  // Decide the pulse from the counter's next value, so that it leaves a flop in
  // the cycle before the due cycle. The generators withdraw on it inside the
  // arbiter loop.
  assign refi_next  = refi_en ? refi_d : refi_q;
  assign due_fire_d = init_done_d && (refi_next <= REFI_STEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_fire_q <= 1'b0;
    end else begin
      due_fire_q <= due_fire_d;
    end
  end

  // Count refreshes due and not yet placed, the one in service and at most one
  // queued behind it. A second can only wait here when tREFI is shorter than a
  // whole refresh, which is a configuration error, and the checker flags a third.
  always_comb begin
    owed_d = owed_q;
    if (due_fire_q && !ref_placed && (owed_q != OWED_MAX)) begin
      owed_d = owed_q + 1'b1;
    end else if (ref_placed && !due_fire_q) begin
      owed_d = owed_q - 1'b1;
    end
    if (regs_sched_init_start) begin
      owed_d = '0;
    end
    pending_d = (owed_d != '0) || (state_d == ST_RFC_WAIT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
      pending_q <= 1'b0;
    end else begin
      owed_q <= owed_d;
      pending_q <= pending_d;
    end
  end

  // due-to-REF delay of the oldest and the waiting refresh
  always_comb begin
    head_delay_d = delay_step(head_delay_q);
    next_delay_d = delay_step(next_delay_q);
    if (ref_placed) begin
      head_delay_d = (due_fire_q && (owed_q == OWED_W'(1'b1))) ? '0 : delay_step(next_delay_q);
      next_delay_d = '0;
    end else if (due_fire_q) begin
      if (owed_q == '0) begin
        head_delay_d = '0;
      end else if (owed_q == OWED_W'(1'b1)) begin
        next_delay_d = '0;
      end
    end
    delay_en = (owed_q != '0) || due_fire_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_delay_q <= '0;
      next_delay_q <= '0;
    end else if (delay_en) begin
      head_delay_q <= head_delay_d;
      next_delay_q <= next_delay_d;
    end
  end

  // report each REF in the cycle it is on DFI
  always_comb begin
    ref_on_dfi = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      ref_on_dfi = ref_on_dfi || (sched_issue[p].valid && (sched_issue[p].cmd == CMD_REF));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_delay_q <= '0;
    end else if (ref_placed) begin
      ref_delay_q <= delay_step(head_delay_q);
    end
  end

  // outputs
  assign ref_gen_pending = pending_q;
  assign ref_gen_due_early = due_fire_q;
  assign ref_gen_owed = (owed_q != '0);
  assign ref_arb_own = own_q;
  assign sched_regs_init_done = init_done_q;
  assign sched_regs_init_busy = init_busy_q;
  assign sched_regs_reseq_busy = reseq_busy_q;
  assign sched_regs_ref_pending = pending_q;
  assign sched_mon_ref_done = ref_on_dfi;
  assign sched_mon_ref_delay = ref_delay_q;
  assign dfi_cke = {NUM_PHASE{cke_q}};
  assign dfi_odt = '0;
  assign dfi_reset_n = {NUM_PHASE{reset_n_q}};
  assign dfi_init_start = init_start_q;
  assign dfi_train_start = train_start_q;

endmodule
