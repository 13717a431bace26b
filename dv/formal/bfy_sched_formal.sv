// Scheduler proof top

module bfy_sched_formal
  import bfy_pkg::*;
  import bfy_formal_pkg::*;
(
    input logic                             clk,
    input logic        [FORMAL_NUM_REQ-1:0] port_sched_acc_valid,
    input bfy_access_t [FORMAL_NUM_REQ-1:0] port_sched_acc,
    input logic                             dfi_init_complete,
    input logic                             dfi_train_done
);

  // Reset in the first step and start initialization in the second, the way the
  // register file does after its own reset. These two flops are the only ones
  // with initial values.
  logic reset_q = 1'b1;
  logic init_pulse_q = 1'b0;
  logic rst_n;
  logic init_start;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
    init_pulse_q <= reset_q;
  end

  assign rst_n = !reset_q;
  assign init_start = init_pulse_q;

  // The generators and bank timers only compare rows for equality, and an access is
  // compared with the row its bank holds when it starts. Two row values give every
  // hit and miss sequence, so the upper row bits are held at zero.
  for (genvar r = 0; r < FORMAL_NUM_REQ; r++) begin : g_row
    e_row_pair :
    assume property (@(posedge clk) port_sched_acc[r].row[ROW_W-1:1] == '0);
  end

  // scheduler outputs
  logic [FORMAL_NUM_REQ-1:0] sched_port_acc_ready;
  logic sched_regs_init_done;
  logic sched_regs_init_busy;
  logic sched_regs_reseq_busy;
  logic sched_regs_ref_pending;
  logic sched_mon_ref_done;
  logic [REF_DELAY_W-1:0] sched_mon_ref_delay;
  logic sched_regs_idle;
  bfy_issue_t [NUM_PHASE-1:0] sched_issue;
  bfy_start_t [FORMAL_NUM_REQ-1:0] sched_mon_start;
  logic [NUM_PHASE-1:0][DFI_ADDR_W-1:0] dfi_address;
  logic [NUM_PHASE-1:0][BA_W-1:0] dfi_bank;
  logic [NUM_PHASE-1:0][BG_W-1:0] dfi_bg;
  logic [NUM_PHASE-1:0] dfi_act_n;
  logic [NUM_PHASE-1:0] dfi_cs_n;
  logic [NUM_PHASE-1:0] dfi_cke;
  logic [NUM_PHASE-1:0] dfi_odt;
  logic [NUM_PHASE-1:0] dfi_reset_n;
  logic dfi_init_start;
  logic dfi_train_start;

  bfy_sched #(
      .NUM_REQ_P     (FORMAL_NUM_REQ),
      .NUM_BG_P      (FORMAL_NUM_BG),
      .BANKS_PER_BG_P(FORMAL_BANKS_PER_BG)
  ) u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_timing             (FORMAL_TIMING),
      .cfg_mr                 (MR_RESET),
      .cfg_part               (SHARED_PARTITION),
      .cfg_train_en           (1'b0),
      .regs_sched_init_start  (init_start),
      .regs_sched_reseq_start (1'b0),
      .regs_sched_reseq_mrs   (1'b0),
      .sched_regs_init_done   (sched_regs_init_done),
      .sched_regs_init_busy   (sched_regs_init_busy),
      .sched_regs_reseq_busy  (sched_regs_reseq_busy),
      .sched_regs_ref_pending (sched_regs_ref_pending),
      .sched_mon_ref_done     (sched_mon_ref_done),
      .sched_mon_ref_delay    (sched_mon_ref_delay),
      .sched_regs_idle        (sched_regs_idle),
      .port_sched_acc_valid   (port_sched_acc_valid),
      .port_sched_acc         (port_sched_acc),
      .sched_port_acc_ready   (sched_port_acc_ready),
      .sched_issue            (sched_issue),
      .sched_mon_start        (sched_mon_start),
      .dfi_address            (dfi_address),
      .dfi_bank               (dfi_bank),
      .dfi_bg                 (dfi_bg),
      .dfi_act_n              (dfi_act_n),
      .dfi_cs_n               (dfi_cs_n),
      .dfi_cke                (dfi_cke),
      .dfi_odt                (dfi_odt),
      .dfi_reset_n            (dfi_reset_n),
      .dfi_init_start         (dfi_init_start),
      .dfi_init_complete      (dfi_init_complete),
      .dfi_train_start        (dfi_train_start),
      .dfi_train_done         (dfi_train_done)
  );

endmodule
