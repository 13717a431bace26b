// Arbiter and rank timer test harness

module bfy_arbiter_harness
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ,
    parameter int unsigned NUM_BG_P  = NUM_BG
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [T_SHORT_W-1:0]                  cfg_cwl,
    input  logic [T_SHORT_W-1:0]                  cfg_t_rrd_s,
    input  logic [T_SHORT_W-1:0]                  cfg_t_rrd_l,
    input  logic [T_SHORT_W-1:0]                  cfg_t_faw,
    input  logic [T_SHORT_W-1:0]                  cfg_t_ccd_s,
    input  logic [T_SHORT_W-1:0]                  cfg_t_ccd_l,
    input  logic [T_SHORT_W-1:0]                  cfg_t_wtr_s,
    input  logic [T_SHORT_W-1:0]                  cfg_t_wtr_l,
    input  logic [T_SHORT_W-1:0]                  cfg_t_rtw,
    input  logic [NUM_REQ_P-1:0]                  slot_enter,
    input  logic [NUM_REQ_P-1:0][            3:0] slot_cmd,
    input  logic [NUM_REQ_P-1:0][     BANK_W-1:0] slot_bank,
    input  logic [NUM_REQ_P-1:0][      ROW_W-1:0] slot_row,
    input  logic [NUM_REQ_P-1:0][COL_BURST_W-1:0] slot_col,
    input  logic [NUM_REQ_P-1:0][  BUF_IDX_W-1:0] slot_buf_idx,
    input  logic [NUM_REQ_P-1:0][    PHASE_W-1:0] slot_phase,
    input  logic [NUM_REQ_P-1:0]                  withdraw,
    input  logic                                  own,
    input  logic                                  maint_valid,
    input  logic [          3:0]                  maint_cmd,
    input  logic [  PHASE_W-1:0]                  maint_phase,
    input  logic [   BANK_W-1:0]                  maint_bank,
    input  logic [     MR_W-1:0]                  maint_mr_value,
    output logic [NUM_REQ_P-1:0]                  busy,
    output logic [NUM_PHASE-1:0]                  issue_valid,
    output logic [NUM_PHASE-1:0][            3:0] issue_cmd,
    output logic [NUM_PHASE-1:0][      REQ_W-1:0] issue_req,
    output logic [NUM_PHASE-1:0][     BANK_W-1:0] issue_bank,
    output logic [NUM_PHASE-1:0][      ROW_W-1:0] issue_row,
    output logic [NUM_PHASE-1:0][COL_BURST_W-1:0] issue_col,
    output logic [NUM_PHASE-1:0][  BUF_IDX_W-1:0] issue_buf_idx,
    output logic [NUM_PHASE-1:0][       MR_W-1:0] issue_mr_value,
    output logic [NUM_PHASE-1:0][ DFI_ADDR_W-1:0] dfi_address,
    output logic [NUM_PHASE-1:0][       BA_W-1:0] dfi_bank,
    output logic [NUM_PHASE-1:0][       BG_W-1:0] dfi_bg,
    output logic [NUM_PHASE-1:0]                  dfi_act_n,
    output logic [NUM_PHASE-1:0]                  dfi_cs_n
);

  bfy_timing_t cfg_timing;
  bfy_slot_t [NUM_REQ_P-1:0] gen_arb_slot;
  bfy_maint_t ref_arb_maint;
  bfy_issue_t [NUM_PHASE-1:0] arb_rank_place;
  bfy_issue_t [NUM_PHASE-1:0] sched_issue;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_act_ok;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_rd_ok;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_wr_ok;

  // reset timing with the rank gaps under test
  always_comb begin
    cfg_timing = TIMING_RESET;
    cfg_timing.cwl = cfg_cwl;
    cfg_timing.t_rrd_s = cfg_t_rrd_s;
    cfg_timing.t_rrd_l = cfg_t_rrd_l;
    cfg_timing.t_faw = cfg_t_faw;
    cfg_timing.t_ccd_s = cfg_t_ccd_s;
    cfg_timing.t_ccd_l = cfg_t_ccd_l;
    cfg_timing.t_wtr_s = cfg_t_wtr_s;
    cfg_timing.t_wtr_l = cfg_t_wtr_l;
    cfg_timing.t_rtw = cfg_t_rtw;
  end

  // pack the slots
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      gen_arb_slot[r] = '{
          enter: slot_enter[r],
          cmd: bfy_cmd_e'(slot_cmd[r]),
          bank: slot_bank[r],
          row: slot_row[r],
          col: slot_col[r],
          buf_idx: slot_buf_idx[r],
          enter_phase: slot_phase[r]
      };
    end
  end

  assign ref_arb_maint = '{
          valid: maint_valid,
          cmd: bfy_cmd_e'(maint_cmd),
          phase: maint_phase,
          bank: maint_bank,
          mr_value: maint_mr_value
      };

  bfy_arbiter #(
      .NUM_REQ_P(NUM_REQ_P),
      .NUM_BG_P (NUM_BG_P)
  ) u_arbiter (
      .clk             (clk),
      .rst_n           (rst_n),
      .gen_arb_slot    (gen_arb_slot),
      .gen_arb_withdraw(withdraw),
      .arb_gen_busy    (busy),
      .ref_arb_own     (own),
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

  // unpack the issue bus
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      issue_valid[p] = sched_issue[p].valid;
      issue_cmd[p] = sched_issue[p].cmd;
      issue_req[p] = sched_issue[p].req;
      issue_bank[p] = sched_issue[p].bank;
      issue_row[p] = sched_issue[p].row;
      issue_col[p] = sched_issue[p].col;
      issue_buf_idx[p] = sched_issue[p].buf_idx;
      issue_mr_value[p] = sched_issue[p].mr_value;
    end
  end

endmodule
