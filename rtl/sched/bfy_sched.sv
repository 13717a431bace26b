// Scheduler

module bfy_sched
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ,
    parameter int unsigned NUM_BG_P = NUM_BG,
    parameter int unsigned BANKS_PER_BG_P = BANKS_PER_BG,
    localparam int unsigned NUM_BANK_P = NUM_BG_P * BANKS_PER_BG_P
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  bfy_timing_t                                   cfg_timing,
    input  logic        [     NUM_MR-1:0][      MR_W-1:0] cfg_mr,
    // Read only by the ownership checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  NUM_REQ_P-1:0][  NUM_BANK-1:0] cfg_part,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          cfg_train_en,
    input  logic                                          regs_sched_init_start,
    input  logic                                          regs_sched_reseq_start,
    input  logic                                          regs_sched_reseq_mrs,
    output logic                                          sched_regs_init_done,
    output logic                                          sched_regs_init_busy,
    output logic                                          sched_regs_reseq_busy,
    output logic                                          sched_regs_ref_pending,
    output logic                                          sched_mon_ref_done,
    output logic        [REF_DELAY_W-1:0]                 sched_mon_ref_delay,
    output logic                                          sched_regs_idle,
    input  logic        [  NUM_REQ_P-1:0]                 port_sched_acc_valid,
    input  bfy_access_t [  NUM_REQ_P-1:0]                 port_sched_acc,
    output logic        [  NUM_REQ_P-1:0]                 sched_port_acc_ready,
    output bfy_issue_t  [  NUM_PHASE-1:0]                 sched_issue,
    output bfy_start_t  [  NUM_REQ_P-1:0]                 sched_mon_start,
    output logic        [  NUM_PHASE-1:0][DFI_ADDR_W-1:0] dfi_address,
    output logic        [  NUM_PHASE-1:0][      BA_W-1:0] dfi_bank,
    output logic        [  NUM_PHASE-1:0][      BG_W-1:0] dfi_bg,
    output logic        [  NUM_PHASE-1:0]                 dfi_act_n,
    output logic        [  NUM_PHASE-1:0]                 dfi_cs_n,
    output logic        [  NUM_PHASE-1:0]                 dfi_cke,
    output logic        [  NUM_PHASE-1:0]                 dfi_odt,
    output logic        [  NUM_PHASE-1:0]                 dfi_reset_n,
    output logic                                          dfi_init_start,
    input  logic                                          dfi_init_complete,
    output logic                                          dfi_train_start,
    input  logic                                          dfi_train_done
);

  // generator links
  bfy_slot_t [NUM_REQ_P-1:0] gen_arb_slot;
  logic [NUM_REQ_P-1:0] gen_arb_withdraw;
  logic [NUM_REQ_P-1:0] arb_gen_busy;
  logic [NUM_REQ_P-1:0] gen_ref_busy;
  logic [NUM_REQ_P-1:0] gen_regs_idle;

  // bank timer links
  logic [NUM_BANK_P-1:0] bank_gen_open;
  logic [NUM_BANK_P-1:0][ROW_W-1:0] bank_gen_row;
  logic [NUM_BANK_P-1:0] bank_gen_open_d;
  logic [NUM_BANK_P-1:0] bank_gen_open_cmd_d;
  logic [NUM_BANK_P-1:0][ROW_W-1:0] bank_gen_row_d;
  logic [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_act_ok_d;
  logic [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_rdwr_ok_d;
  logic [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_pre_ok_d;
  logic [NUM_BANK_P-1:0] bank_ref_pre_ok;

  // arbiter, rank timer and refresh links
  bfy_issue_t [NUM_PHASE-1:0] arb_rank_place;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_act_ok;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_rd_ok;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_wr_ok;
  logic ref_gen_pending;
  logic ref_gen_due_early;
  logic ref_gen_owed;
  logic ref_arb_own;
  bfy_maint_t ref_arb_maint;

  // bank timers, numbered group-major
  for (genvar t = 0; t < NUM_BANK_P; t++) begin : g_bank
    localparam int unsigned BANK_CODE = (t / BANKS_PER_BG_P) * BANKS_PER_BG + (t % BANKS_PER_BG_P);

    bfy_bank_timer #(
        .BANK_INDEX(BANK_CODE)
    ) u_bank_timer (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cfg_timing          (cfg_timing),
        .regs_bank_init_start(regs_sched_init_start),
        .sched_issue         (sched_issue),
        .bank_gen_open       (bank_gen_open[t]),
        .bank_gen_row        (bank_gen_row[t]),
        .bank_gen_open_d     (bank_gen_open_d[t]),
        .bank_gen_open_cmd_d (bank_gen_open_cmd_d[t]),
        .bank_gen_row_d      (bank_gen_row_d[t]),
        .bank_gen_act_ok_d   (bank_gen_act_ok_d[t]),
        .bank_gen_rdwr_ok_d  (bank_gen_rdwr_ok_d[t]),
        .bank_gen_pre_ok_d   (bank_gen_pre_ok_d[t]),
        .bank_ref_pre_ok     (bank_ref_pre_ok[t])
    );
  end

  // command generators
  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_gen
    bfy_cmd_gen #(
        .REQ_INDEX     (r),
        .NUM_BG_P      (NUM_BG_P),
        .BANKS_PER_BG_P(BANKS_PER_BG_P)
    ) u_cmd_gen (
        .clk               (clk),
        .rst_n             (rst_n),
        .port_gen_acc_valid(port_sched_acc_valid[r]),
        .port_gen_acc      (port_sched_acc[r]),
        .gen_port_acc_ready(sched_port_acc_ready[r]),
        .sched_issue       (sched_issue),
        .bank_gen_open     (bank_gen_open),
        .bank_gen_row      (bank_gen_row),
        .bank_gen_open_d   (bank_gen_open_d),
        .bank_gen_open_cmd_d(bank_gen_open_cmd_d),
        .bank_gen_row_d    (bank_gen_row_d),
        .bank_gen_act_ok_d (bank_gen_act_ok_d),
        .bank_gen_rdwr_ok_d(bank_gen_rdwr_ok_d),
        .bank_gen_pre_ok_d (bank_gen_pre_ok_d),
        .ref_gen_pending   (ref_gen_pending),
        .ref_gen_due_early (ref_gen_due_early),
        .ref_gen_owed      (ref_gen_owed),
        .gen_arb_slot      (gen_arb_slot[r]),
        .gen_arb_withdraw  (gen_arb_withdraw[r]),
        .gen_ref_busy      (gen_ref_busy[r]),
        .gen_mon_start     (sched_mon_start[r]),
        .gen_regs_idle     (gen_regs_idle[r])
    );
  end

  bfy_arbiter #(
      .NUM_REQ_P(NUM_REQ_P),
      .NUM_BG_P (NUM_BG_P)
  ) u_arbiter (
      .clk             (clk),
      .rst_n           (rst_n),
      .gen_arb_slot    (gen_arb_slot),
      .gen_arb_withdraw(gen_arb_withdraw),
      .arb_gen_busy    (arb_gen_busy),
      .ref_arb_own     (ref_arb_own),
      .ref_arb_maint   (ref_arb_maint),
      .rank_arb_act_ok (rank_arb_act_ok),
      .rank_arb_rd_ok  (rank_arb_rd_ok),
      .rank_arb_wr_ok  (rank_arb_wr_ok),
      .arb_rank_place  (arb_rank_place),
      .sched_issue     (sched_issue),
      .dfi_address     (dfi_address),
      .dfi_bank        (dfi_bank),
      .dfi_bg          (dfi_bg),
      .dfi_act_n       (dfi_act_n),
      .dfi_cs_n        (dfi_cs_n)
  );

  bfy_rank_timer #(
      .NUM_BG_P(NUM_BG_P)
  ) u_rank_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_timing     (cfg_timing),
      .arb_rank_place (arb_rank_place),
      .rank_arb_act_ok(rank_arb_act_ok),
      .rank_arb_rd_ok (rank_arb_rd_ok),
      .rank_arb_wr_ok (rank_arb_wr_ok)
  );

  bfy_refresh #(
      .NUM_REQ_P (NUM_REQ_P),
      .NUM_BANK_P(NUM_BANK_P)
  ) u_refresh (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_timing            (cfg_timing),
      .cfg_mr                (cfg_mr),
      .cfg_train_en          (cfg_train_en),
      .regs_sched_init_start (regs_sched_init_start),
      .regs_sched_reseq_start(regs_sched_reseq_start),
      .regs_sched_reseq_mrs  (regs_sched_reseq_mrs),
      .sched_issue           (sched_issue),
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

  // idle once no generator holds an access and every slot is empty
  assign sched_regs_idle = (gen_regs_idle == '1) && (arb_gen_busy == '0);

endmodule
