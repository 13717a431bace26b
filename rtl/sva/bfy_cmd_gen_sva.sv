// Checker for bfy_cmd_gen

module bfy_cmd_gen_sva
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_BG_P = NUM_BG,
    parameter int unsigned BANKS_PER_BG_P = BANKS_PER_BG,
    // Cycles a current access may wait outside a refresh. The worst case with
    // every timing register at its largest value is below 1,700.
    parameter int unsigned START_WAIT_LIMIT = 4096,
    localparam int unsigned NUM_BANK_P = NUM_BG_P * BANKS_PER_BG_P,
    localparam int unsigned TIMER_W = (NUM_BANK_P > 1) ? $clog2(NUM_BANK_P) : 1,
    localparam int unsigned HELD_W = 2,
    localparam int unsigned WAIT_COUNT_W = 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      port_gen_acc_valid,
    input logic                                      gen_port_acc_ready,
    input logic        [  NUM_BANK_P-1:0]            bank_gen_open,
    input logic        [  NUM_BANK_P-1:0][ROW_W-1:0] bank_gen_row,
    input logic                                      ref_gen_pending,
    input logic                                      ref_gen_due_early,
    input logic                                      ref_gen_owed,
    input bfy_slot_t                                 gen_arb_slot,
    input logic                                      gen_arb_withdraw,
    input logic                                      gen_ref_busy,
    input bfy_start_t                                gen_mon_start,
    input bfy_access_t                               cur_q,
    input logic                                      cur_valid_q,
    input logic                                      cur_window_q,
    input logic        [WAIT_COUNT_W-1:0]            wait_count,
    input logic                                      wait_valid,
    input logic        [      HELD_W-1:0]            held_q,
    input logic                                      cmd_wait_q,
    // Only the command of the held slot is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_slot_t                                 slot_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                      own_issue,
    input logic                                      own_column,
    input logic                                      finish,
    input logic                                      start,
    input bfy_class_e                                start_class_d,
    input logic        [   NUM_PHASE-1:0]            next_ok,
    input logic                                      enter_d,
    input logic                                      slot_enter_q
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

  localparam int unsigned STALL_W = $clog2(START_WAIT_LIMIT + 1);
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(3);

  logic [NUM_PHASE-1:0] ok_q;
  logic hold_q;
  logic row_waiting;
  logic [STALL_W-1:0] stall_q;
  logic [TIMER_W-1:0] slot_timer;
  logic slot_open;
  logic slot_hit;
  logic column_cmd;
  logic row_cmd;
  logic lowest_ok;
  logic cmd_fits;
  logic stall_counts;

  function automatic logic [TIMER_W-1:0] timer_index(input logic [BANK_W-1:0] bank);
    logic [  BG_W-1:0] group;
    logic [  BA_W-1:0] address;
    // The upper bits go unused when fewer banks are built.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BANK_W-1:0] index;
    /* verilator lint_on UNUSEDSIGNAL */
    {group, address} = bank;
    index = BANK_W'(group) * BANK_W'(BANKS_PER_BG_P) + BANK_W'(address);
    return index[TIMER_W-1:0];
  endfunction

  // keep the inputs of the entry decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_q   <= '0;
      hold_q <= 1'b0;
    end else begin
      ok_q   <= next_ok;
      hold_q <= ref_gen_due_early || ref_gen_owed;
    end
  end

  // Count cycles without progress. A refresh is the only wait that does not
  // count, because its length is set outside the scheduler.
  assign stall_counts = cur_valid_q && !finish && !ref_gen_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (start || !cur_valid_q) begin
      stall_q <= '0;
    end else if (stall_counts && (stall_q != STALL_W'(START_WAIT_LIMIT))) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // entered command against the bank state
  assign slot_timer = timer_index(gen_arb_slot.bank);
  assign slot_open = bank_gen_open[slot_timer];
  assign slot_hit = slot_open && (bank_gen_row[slot_timer] == gen_arb_slot.row);
  assign column_cmd = (gen_arb_slot.cmd == CMD_RD) || (gen_arb_slot.cmd == CMD_WR);
  assign row_cmd = (gen_arb_slot.cmd == CMD_ACT) || (gen_arb_slot.cmd == CMD_PRE);
  assign row_waiting = cmd_wait_q && !own_issue && ((slot_q.cmd == CMD_ACT) || (slot_q.cmd == CMD_PRE));

  always_comb begin
    lowest_ok = ok_q[gen_arb_slot.enter_phase];
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (PHASE_W'(p) < gen_arb_slot.enter_phase) begin
        lowest_ok = lowest_ok && !ok_q[p];
      end
    end
  end

  always_comb begin
    cmd_fits = 1'b0;
    if (gen_arb_slot.cmd == CMD_ACT) begin
      cmd_fits = !slot_open;
    end else if (gen_arb_slot.cmd == CMD_PRE) begin
      cmd_fits = slot_open && !slot_hit;
    end else if (column_cmd) begin
      cmd_fits = slot_hit && ((gen_arb_slot.cmd == CMD_WR) == cur_q.write);
    end
  end

  // queue bookkeeping
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!checks_on) (held_q != HELD_MAX) || !gen_port_acc_ready);

  a_wait_behind_current :
  assert property (@(posedge clk) disable iff (!checks_on) cur_valid_q || (wait_count == '0));

  a_start_has_access :
  assert property (@(posedge clk) disable iff (!checks_on) !start || wait_valid || port_gen_acc_valid);

  // the start event leaves a flop one cycle after the start
  a_start_event_delay :
  assert property (@(posedge clk) disable iff (!checks_on) gen_mon_start.valid == $past(start));

  a_start_event_class :
  assert property (@(posedge clk) disable iff (!checks_on)
      gen_mon_start.valid |-> (gen_mon_start.acc_class == $past(
      start_class_d
  )));

  // one command at a time, issued only after it entered
  a_own_after_entry :
  assert property (@(posedge clk) disable iff (!checks_on) !own_issue || cmd_wait_q);

  a_finish_current :
  assert property (@(posedge clk) disable iff (!checks_on) !own_column || cur_valid_q);

  a_enter_spaced :
  assert property (@(posedge clk) disable iff (!checks_on) !(slot_enter_q && enter_d));

  // entry at the lowest legal phase, with the command the bank state calls for
  a_enter_phase :
  assert property (@(posedge clk) disable iff (!checks_on) !gen_arb_slot.enter || lowest_ok);

  a_enter_cmd :
  assert property (@(posedge clk) disable iff (!checks_on) !gen_arb_slot.enter || cmd_fits);

  a_enter_access :
  assert property (@(posedge clk) disable iff (!checks_on)
      !gen_arb_slot.enter || (cur_valid_q && (gen_arb_slot.bank == cur_q.bank)
      && (gen_arb_slot.row == cur_q.row) && (gen_arb_slot.col == cur_q.col)
      && (gen_arb_slot.buf_idx == cur_q.buf_idx)));

  // refresh rules
  a_hold_admits_drain :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(gen_arb_slot.enter && hold_q) || (column_cmd && !cur_window_q));

  a_due_admits_column :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(gen_arb_slot.enter && ref_gen_due_early) || !row_cmd);

  a_due_withdraws_row :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(ref_gen_due_early && row_waiting) || gen_arb_withdraw || slot_enter_q);

  a_withdraw_on_due :
  assert property (@(posedge clk) disable iff (!checks_on) !gen_arb_withdraw || ref_gen_due_early);

  a_busy_while_pending :
  assert property (@(posedge clk) disable iff (!checks_on) !gen_ref_busy || ref_gen_pending);

  a_busy_pre_due :
  assert property (@(posedge clk) disable iff (!checks_on) !gen_ref_busy || !cur_window_q);

  a_start_closed_pending :
  assert property (@(posedge clk) disable iff (!checks_on)
      !(start && ref_gen_pending) || start_class_d[0]);

  // bounded progress of the current access
  a_start_bound :
  assert property (@(posedge clk) disable iff (!checks_on) stall_q != STALL_W'(START_WAIT_LIMIT));

endmodule

bind bfy_cmd_gen bfy_cmd_gen_sva #(
    .NUM_BG_P      (NUM_BG_P),
    .BANKS_PER_BG_P(BANKS_PER_BG_P)
) u_bfy_cmd_gen_sva (.*);
