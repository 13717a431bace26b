// Per-bank state and timing

module bfy_bank_timer
  import bfy_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Only the bank parameters of the shared timing struct are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bfy_timing_t                 cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        regs_bank_init_start,
    input  bfy_issue_t  [NUM_PHASE-1:0] sched_issue,
    output logic                        bank_gen_open,
    output logic        [    ROW_W-1:0] bank_gen_row,
    output logic                        bank_gen_open_d,
    output logic                        bank_gen_open_cmd_d,
    output logic        [    ROW_W-1:0] bank_gen_row_d,
    output logic        [NUM_PHASE-1:0] bank_gen_act_ok_d,
    output logic        [NUM_PHASE-1:0] bank_gen_rdwr_ok_d,
    output logic        [NUM_PHASE-1:0] bank_gen_pre_ok_d,
    output logic                        bank_ref_pre_ok
);

  localparam int unsigned GAP_W = T_LONG_W + 1;
  localparam int unsigned SHORT_WAIT_W = T_SHORT_W;
  localparam int unsigned WR_WAIT_W = T_SHORT_W + 1;
  localparam int unsigned LONG_WAIT_W = T_LONG_W;
  localparam logic [GAP_W-1:0] CYCLE_CLOCKS = GAP_W'(NUM_PHASE);
  localparam logic [GAP_W-1:0] LOAD_CLOCKS = GAP_W'(2 * NUM_PHASE);
  localparam logic [BANK_W-1:0] BANK_CODE = BANK_W'(BANK_INDEX);

  // clocks still to wait, counted from phase 0 of the next cycle
  typedef struct packed {
    logic [LONG_WAIT_W-1:0]  act_after_pre;
    logic [SHORT_WAIT_W-1:0] act_after_act;
    logic [SHORT_WAIT_W-1:0] col_after_act;
    logic [SHORT_WAIT_W-1:0] pre_after_act;
    logic [SHORT_WAIT_W-1:0] pre_after_rd;
    logic [WR_WAIT_W-1:0]    pre_after_wr;
  } bank_wait_t;

  bank_wait_t wait_q;
  bank_wait_t wait_d;
  logic wait_en;
  logic open_q;
  logic open_d;
  logic open_cmd_d;
  logic [ROW_W-1:0] row_q;
  logic [ROW_W-1:0] row_d;
  logic row_en;
  logic [GAP_W-1:0] write_recovery;
  logic [NUM_PHASE-1:0] act_hit;
  logic [NUM_PHASE-1:0] rd_hit;
  logic [NUM_PHASE-1:0] wr_hit;
  logic [NUM_PHASE-1:0] pre_hit;
  logic [NUM_PHASE-1:0] ref_hit;
  logic pre_now_blocked;

  // remaining clocks after a command at this phase, seen one cycle late
  function automatic logic [GAP_W-1:0] wait_load(input logic [GAP_W-1:0] gap,
                                                 input logic [PHASE_W-1:0] phase);
    logic [GAP_W-1:0] reach;
    reach = gap + GAP_W'(phase);
    return (reach > LOAD_CLOCKS) ? reach - LOAD_CLOCKS : '0;
  endfunction

  function automatic logic [GAP_W-1:0] wait_step(input logic [GAP_W-1:0] remain);
    return (remain > CYCLE_CLOCKS) ? remain - CYCLE_CLOCKS : '0;
  endfunction

  // bit p set when phase p has waited long enough
  function automatic logic [NUM_PHASE-1:0] phase_ok(input logic [GAP_W-1:0] remain);
    logic [NUM_PHASE-1:0] ok;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      ok[p] = (remain[GAP_W-1:PHASE_W] == '0) && (remain[PHASE_W-1:0] <= PHASE_W'(p));
    end
    return ok;
  endfunction

  // a command at this phase still forbids PRE at phase 0 of the next cycle
  function automatic logic blocks_next(input logic [GAP_W-1:0] gap,
                                       input logic [PHASE_W-1:0] phase);
    return (gap + GAP_W'(phase)) > CYCLE_CLOCKS;
  endfunction

  assign write_recovery = GAP_W'(cfg_timing.cwl) + CYCLE_CLOCKS + GAP_W'(cfg_timing.t_wr);

  // decode the issue bus for this bank
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic own;
      own = sched_issue[p].valid && (sched_issue[p].bank == BANK_CODE);
      act_hit[p] = own && (sched_issue[p].cmd == CMD_ACT);
      rd_hit[p] = own && (sched_issue[p].cmd == CMD_RD);
      wr_hit[p] = own && (sched_issue[p].cmd == CMD_WR);
      pre_hit[p] = (own && (sched_issue[p].cmd == CMD_PRE))
          || (sched_issue[p].valid && (sched_issue[p].cmd == CMD_PREA));
      ref_hit[p] = sched_issue[p].valid && (sched_issue[p].cmd == CMD_REF);
    end
  end

  // count down, then restart from the latest command of each kind
  always_comb begin
    wait_d.act_after_pre = LONG_WAIT_W'(wait_step(GAP_W'(wait_q.act_after_pre)));
    wait_d.act_after_act = SHORT_WAIT_W'(wait_step(GAP_W'(wait_q.act_after_act)));
    wait_d.col_after_act = SHORT_WAIT_W'(wait_step(GAP_W'(wait_q.col_after_act)));
    wait_d.pre_after_act = SHORT_WAIT_W'(wait_step(GAP_W'(wait_q.pre_after_act)));
    wait_d.pre_after_rd = SHORT_WAIT_W'(wait_step(GAP_W'(wait_q.pre_after_rd)));
    wait_d.pre_after_wr = WR_WAIT_W'(wait_step(GAP_W'(wait_q.pre_after_wr)));
    open_d = open_q;
    row_d = row_q;
    row_en = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (act_hit[p]) begin
        wait_d.act_after_act = SHORT_WAIT_W'(wait_load(GAP_W'(cfg_timing.t_rc), PHASE_W'(p)));
        wait_d.col_after_act = SHORT_WAIT_W'(wait_load(GAP_W'(cfg_timing.t_rcd), PHASE_W'(p)));
        wait_d.pre_after_act = SHORT_WAIT_W'(wait_load(GAP_W'(cfg_timing.t_ras), PHASE_W'(p)));
        open_d = 1'b1;
        row_d = sched_issue[p].row;
        row_en = 1'b1;
      end
      if (rd_hit[p]) begin
        wait_d.pre_after_rd = SHORT_WAIT_W'(wait_load(GAP_W'(cfg_timing.t_rtp), PHASE_W'(p)));
      end
      if (wr_hit[p]) begin
        wait_d.pre_after_wr = WR_WAIT_W'(wait_load(write_recovery, PHASE_W'(p)));
      end
      if (pre_hit[p]) begin
        wait_d.act_after_pre = LONG_WAIT_W'(wait_load(GAP_W'(cfg_timing.t_rp), PHASE_W'(p)));
        open_d = 1'b0;
      end
      if (ref_hit[p]) begin
        wait_d.act_after_pre = LONG_WAIT_W'(wait_load(GAP_W'(cfg_timing.t_rfc), PHASE_W'(p)));
        open_d = 1'b0;
      end
    end

    // open state from the issue bus alone, before the initialization clear
    open_cmd_d = open_d;

    // mark the bank idle when the DRAM is initialized again
    if (regs_bank_init_start) begin
      wait_d = '0;
      open_d = 1'b0;
    end
  end

  assign wait_en = (wait_q != '0) || (act_hit != '0) || (rd_hit != '0) || (wr_hit != '0)
      || (pre_hit != '0) || (ref_hit != '0) || regs_bank_init_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (wait_en) begin
      wait_q <= wait_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= open_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (row_en) begin
      row_q <= row_d;
    end
  end

  // row state, as of this cycle and the next
  assign bank_gen_open = open_q;
  assign bank_gen_row = row_q;
  assign bank_gen_open_d = open_d;

  // The generators' refresh busy flags take the open state without the
  // initialization clear, so that no path runs from the start input through
  // them to the refresh PREA. The two differ only in the start cycle, where
  // the refresh engine reads the flags only after a REF has closed every bank.
  assign bank_gen_open_cmd_d = open_cmd_d;
  assign bank_gen_row_d = row_d;

  // legal phases of the next cycle
  assign bank_gen_act_ok_d = phase_ok(
      GAP_W'(wait_d.act_after_pre)
  ) & phase_ok(
      GAP_W'(wait_d.act_after_act)
  );
  assign bank_gen_rdwr_ok_d = phase_ok(GAP_W'(wait_d.col_after_act));
  assign bank_gen_pre_ok_d = phase_ok(
      GAP_W'(wait_d.pre_after_act)
  ) & phase_ok(
      GAP_W'(wait_d.pre_after_rd)
  ) & phase_ok(
      GAP_W'(wait_d.pre_after_wr)
  );

  // Fold in this cycle's issue bus, because the refresh engine can place PREA in the
  // cycle a RD is on DFI and a short tRTP may still forbid it.
  always_comb begin
    pre_now_blocked = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      pre_now_blocked = pre_now_blocked ||
          (act_hit[p] && blocks_next(GAP_W'(cfg_timing.t_ras), PHASE_W'(p))) ||
          (rd_hit[p] && blocks_next(GAP_W'(cfg_timing.t_rtp), PHASE_W'(p))) ||
          (wr_hit[p] && blocks_next(write_recovery, PHASE_W'(p)));
    end
  end

  assign bank_ref_pre_ok = (wait_q.pre_after_act == '0)
      && (wait_q.pre_after_rd == '0) && (wait_q.pre_after_wr == '0) && !pre_now_blocked;

endmodule
