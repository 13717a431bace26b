// Refresh engine unit harness

module bfy_refresh_harness
  import bfy_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  bfy_timing_t                               cfg_timing,
    input  logic        [     NUM_MR-1:0][  MR_W-1:0] cfg_mr,
    input  logic                                      cfg_train_en,
    input  logic                                      regs_sched_init_start,
    input  logic                                      regs_sched_reseq_start,
    input  logic                                      regs_sched_reseq_mrs,
    input  logic        [    NUM_REQ-1:0]             gen_ref_busy,
    input  logic        [   NUM_BANK-1:0]             bank_ref_pre_ok,
    input  logic                                      tb_fifo_valid,
    input  logic        [            3:0]             tb_fifo_cmd,
    input  logic        [    PHASE_W-1:0]             tb_fifo_phase,
    output logic                                      tb_fifo_placed,
    input  logic        [            3:0]             tb_idle_cmd,
    output logic                                      ref_gen_pending,
    output logic                                      ref_gen_due_early,
    output logic                                      ref_gen_owed,
    output logic                                      ref_arb_own,
    output logic                                      maint_valid,
    output logic        [            3:0]             maint_cmd,
    output logic        [    PHASE_W-1:0]             maint_phase,
    output logic                                      sched_regs_init_done,
    output logic                                      sched_regs_init_busy,
    output logic                                      sched_regs_reseq_busy,
    output logic                                      sched_regs_ref_pending,
    output logic                                      sched_mon_ref_done,
    output logic        [REF_DELAY_W-1:0]             sched_mon_ref_delay,
    output logic        [  NUM_PHASE-1:0]             dfi_cke,
    output logic        [  NUM_PHASE-1:0]             dfi_odt,
    output logic        [  NUM_PHASE-1:0]             dfi_reset_n,
    output logic                                      dfi_init_start,
    input  logic                                      dfi_init_complete,
    output logic                                      dfi_train_start,
    input  logic                                      dfi_train_done,
    output logic        [  NUM_PHASE-1:0]             issue_valid,
    output logic        [  NUM_PHASE-1:0][       3:0] issue_cmd,
    output logic        [  NUM_PHASE-1:0][BANK_W-1:0] issue_bank,
    output logic        [  NUM_PHASE-1:0][  MR_W-1:0] issue_mr_value
);

  bfy_maint_t ref_arb_maint;
  bfy_issue_t [NUM_PHASE-1:0] issue_q;
  bfy_issue_t [NUM_PHASE-1:0] issue_d;

  bfy_refresh #(
      .NUM_REQ_P (NUM_REQ),
      .NUM_BANK_P(NUM_BANK)
  ) u_refresh (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_timing            (cfg_timing),
      .cfg_mr                (cfg_mr),
      .cfg_train_en          (cfg_train_en),
      .regs_sched_init_start (regs_sched_init_start),
      .regs_sched_reseq_start(regs_sched_reseq_start),
      .regs_sched_reseq_mrs  (regs_sched_reseq_mrs),
      .sched_issue           (issue_q),
      .gen_ref_busy          (gen_ref_busy),
      .bank_ref_pre_ok       (bank_ref_pre_ok),
      .ref_gen_pending       (ref_gen_pending),
      .ref_gen_due_early     (ref_gen_due_early),
      .ref_gen_owed          (ref_gen_owed),
      .ref_arb_own           (ref_arb_own),
      .ref_arb_maint         (ref_arb_maint),
      .sched_regs_init_done  (sched_regs_init_done),
      .sched_regs_init_busy  (sched_regs_init_busy),
      .sched_regs_reseq_busy (sched_regs_reseq_busy),
      .sched_regs_ref_pending(sched_regs_ref_pending),
      .sched_mon_ref_done    (sched_mon_ref_done),
      .sched_mon_ref_delay   (sched_mon_ref_delay),
      .dfi_cke               (dfi_cke),
      .dfi_odt               (dfi_odt),
      .dfi_reset_n           (dfi_reset_n),
      .dfi_init_start        (dfi_init_start),
      .dfi_init_complete     (dfi_init_complete),
      .dfi_train_start       (dfi_train_start),
      .dfi_train_done        (dfi_train_done)
  );

  // Place like the arbiter: maintenance at its phase, and the testbench's FIFO
  // command only while the engine neither owns the bus nor places maintenance.
  assign tb_fifo_placed = tb_fifo_valid && !ref_arb_own && !ref_arb_maint.valid;

  // Phases without a command carry a junk code, so a consumer must look at valid.
  always_comb begin
    issue_d = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      issue_d[p].cmd = bfy_cmd_e'(tb_idle_cmd);
    end
    if (ref_arb_maint.valid) begin
      issue_d[ref_arb_maint.phase].valid = 1'b1;
      issue_d[ref_arb_maint.phase].cmd = ref_arb_maint.cmd;
      issue_d[ref_arb_maint.phase].bank = ref_arb_maint.bank;
      issue_d[ref_arb_maint.phase].mr_value = ref_arb_maint.mr_value;
    end
    if (tb_fifo_placed) begin
      issue_d[tb_fifo_phase].valid = 1'b1;
      issue_d[tb_fifo_phase].cmd   = bfy_cmd_e'(tb_fifo_cmd);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else begin
      issue_q <= issue_d;
    end
  end

  // flatten for the testbench
  assign maint_valid = ref_arb_maint.valid;
  assign maint_cmd   = ref_arb_maint.cmd;
  assign maint_phase = ref_arb_maint.phase;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      issue_valid[p] = issue_q[p].valid;
      issue_cmd[p] = issue_q[p].cmd;
      issue_bank[p] = issue_q[p].bank;
      issue_mr_value[p] = issue_q[p].mr_value;
    end
  end

endmodule
