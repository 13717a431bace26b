// Per-requestor command generator

module bfy_cmd_gen
  import bfy_pkg::*;
#(
    parameter int unsigned REQ_INDEX = 0,
    parameter int unsigned NUM_BG_P = NUM_BG,
    parameter int unsigned BANKS_PER_BG_P = BANKS_PER_BG,
    localparam int unsigned NUM_BANK_P = NUM_BG_P * BANKS_PER_BG_P,
    localparam int unsigned TIMER_W = (NUM_BANK_P > 1) ? $clog2(NUM_BANK_P) : 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        port_gen_acc_valid,
    input  bfy_access_t                                 port_gen_acc,
    output logic                                        gen_port_acc_ready,
    input  bfy_issue_t  [ NUM_PHASE-1:0]                sched_issue,
    input  logic        [NUM_BANK_P-1:0]                bank_gen_open,
    input  logic        [NUM_BANK_P-1:0][    ROW_W-1:0] bank_gen_row,
    input  logic        [NUM_BANK_P-1:0]                bank_gen_open_d,
    input  logic        [NUM_BANK_P-1:0]                bank_gen_open_cmd_d,
    input  logic        [NUM_BANK_P-1:0][    ROW_W-1:0] bank_gen_row_d,
    input  logic        [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_act_ok_d,
    input  logic        [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_rdwr_ok_d,
    input  logic        [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_pre_ok_d,
    input  logic                                        ref_gen_pending,
    input  logic                                        ref_gen_due_early,
    input  logic                                        ref_gen_owed,
    output bfy_slot_t                                   gen_arb_slot,
    output logic                                        gen_arb_withdraw,
    output logic                                        gen_ref_busy,
    output bfy_start_t                                  gen_mon_start,
    output logic                                        gen_regs_idle
);

  localparam int unsigned WAIT_DEPTH = 2;
  localparam int unsigned WAIT_COUNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(WAIT_DEPTH + 2);
  localparam logic [HELD_W-1:0] HELD_MAX = HELD_W'(WAIT_DEPTH + 1);
  localparam logic [REQ_W-1:0] REQ_CODE = REQ_W'(REQ_INDEX);

  // timer of a bank number {BG, BA}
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

  function automatic logic [PHASE_W-1:0] first_phase(input logic [NUM_PHASE-1:0] ok);
    logic [PHASE_W-1:0] phase;
    logic found;
    phase = '0;
    found = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (ok[p] && !found) begin
        phase = PHASE_W'(p);
        found = 1'b1;
      end
    end
    return phase;
  endfunction

  function automatic logic row_command(input bfy_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_PRE);
  endfunction

  function automatic logic column_command(input bfy_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  // current access and its flags
  bfy_access_t cur_q;
  bfy_access_t cur_d;
  logic cur_valid_q;
  logic cur_valid_d;
  logic cur_window_q;
  logic cur_window_d;
  logic ready_q;
  logic ready_d;

  // waiting accesses
  logic wait_push;
  logic wait_push_ready;
  logic wait_valid;
  logic wait_pop;
  bfy_access_t wait_head;
  logic [WAIT_COUNT_W-1:0] wait_count;

  // slot and refresh state
  bfy_slot_t slot_q;
  bfy_slot_t slot_d;
  logic slot_enter_q;
  logic cmd_wait_q;
  logic cmd_wait_d;
  logic hold_next;

  // issue bus decode
  logic own_issue;
  logic own_column;

  // access flow
  logic finish;
  logic cur_free;
  logic acc_take;
  logic start;
  bfy_access_t start_acc;
  logic [HELD_W-1:0] held_q;
  logic [HELD_W-1:0] held_d;

  // next command choice
  logic [TIMER_W-1:0] next_timer;
  logic next_hit;
  bfy_cmd_e next_cmd;
  logic [NUM_PHASE-1:0] next_ok;
  logic next_allowed;
  logic slot_free;
  logic enter_cancel;
  logic withdraw;
  logic enter_d;

  // start class and drain state
  logic [TIMER_W-1:0] start_timer;
  logic start_hit;
  logic [TIMER_W-1:0] cur_timer;
  logic cur_hit_d;

  // watch the issue bus for own commands
  always_comb begin
    own_issue  = 1'b0;
    own_column = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (sched_issue[p].valid && (sched_issue[p].req == REQ_CODE)) begin
        if (row_command(sched_issue[p].cmd) || column_command(sched_issue[p].cmd)) begin
          own_issue = 1'b1;
        end
        if (column_command(sched_issue[p].cmd)) begin
          own_column = 1'b1;
        end
      end
    end
  end

  // move on in the cycle the RD or WR is on DFI
  assign finish = cur_valid_q && own_column;
  assign cur_free = !cur_valid_q || finish;
  assign acc_take = port_gen_acc_valid && ready_q;
  assign start = cur_free && (wait_valid || acc_take);
  assign start_acc = wait_valid ? wait_head : port_gen_acc;
  assign wait_pop = cur_free && wait_valid;
  assign wait_push = acc_take && !(cur_free && !wait_valid) && wait_push_ready;

  bfy_fifo #(
      .WIDTH($bits(bfy_access_t)),
      .DEPTH(WAIT_DEPTH)
  ) u_wait_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wait_push),
      .wr_ready(wait_push_ready),
      .wr_data (port_gen_acc),
      .rd_valid(wait_valid),
      .rd_ready(wait_pop),
      .rd_data (wait_head),
      .count   (wait_count)
  );

  // count held accesses, ready only below the limit
  assign held_q = HELD_W'(cur_valid_q) + wait_count;
  assign held_d = held_q + HELD_W'(acc_take) - HELD_W'(finish);
  // Keep the place of an access whose RD or WR is on DFI this cycle for one
  // more cycle, so that the port's window frees two cycles after the command.
  assign ready_d = finish ? (held_d < HELD_MAX - 1'b1) : (held_d != HELD_MAX);

  // An access that starts while a refresh is pending waits for that refresh. The
  // flag clears when the pending period ends, and a refresh queued behind
  // another keeps it, because no such access can hold an open row then.
  assign cur_d = start ? start_acc : cur_q;
  assign cur_valid_d = start || (cur_valid_q && !finish);
  assign cur_window_d = start ? ref_gen_pending : (cur_window_q && ref_gen_pending);

  // Hold entries of the next cycle from the early due pulse until the REF is on
  // DFI. The owed flag falls in the REF cycle, and the bank timers take over.
  assign hold_next = ref_gen_due_early || ref_gen_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      cur_window_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      cur_valid_q  <= cur_valid_d;
      cur_window_q <= cur_window_d;
      ready_q      <= ready_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
    end else if (start) begin
      cur_q <= cur_d;
    end
  end

  // choose the next command from the bank state of the next cycle
  assign next_timer = timer_index(cur_d.bank);
  assign next_hit   = bank_gen_open_d[next_timer] && (bank_gen_row_d[next_timer] == cur_d.row);

  always_comb begin
    if (!bank_gen_open_d[next_timer]) begin
      next_cmd = CMD_ACT;
      next_ok  = bank_gen_act_ok_d[next_timer];
    end else if (next_hit) begin
      next_cmd = cur_d.write ? CMD_WR : CMD_RD;
      next_ok  = bank_gen_rdwr_ok_d[next_timer];
    end else begin
      next_cmd = CMD_PRE;
      next_ok  = bank_gen_pre_ok_d[next_timer];
    end
  end

  // a refresh hold admits only pre-due RD and WR
  assign next_allowed = !hold_next || (column_command(next_cmd) && !cur_window_d);

  // Drop a row command that enters in the cycle before the due cycle, and
  // withdraw one that entered earlier and is not yet on DFI. Either could be
  // placed now and reach DFI in the due cycle.
  assign enter_cancel = slot_enter_q && ref_gen_due_early && row_command(slot_q.cmd);
  assign withdraw = ref_gen_due_early && cmd_wait_q && !slot_enter_q && !own_issue && row_command(
      slot_q.cmd
  );

  // the slot is free again once the command is on DFI or withdrawn
  assign slot_free = !cmd_wait_q || own_issue || withdraw || enter_cancel;
  assign enter_d = cur_valid_d && slot_free && (next_ok != '0) && next_allowed;
  assign cmd_wait_d = enter_d || (cmd_wait_q && !slot_free);

  always_comb begin
    slot_d = slot_q;
    slot_d.enter = 1'b0;
    slot_d.cmd = next_cmd;
    slot_d.bank = cur_d.bank;
    slot_d.row = cur_d.row;
    slot_d.col = cur_d.col;
    slot_d.buf_idx = cur_d.buf_idx;
    slot_d.enter_phase = first_phase(next_ok);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_enter_q <= 1'b0;
      cmd_wait_q   <= 1'b0;
    end else begin
      slot_enter_q <= enter_d;
      cmd_wait_q   <= cmd_wait_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (enter_d) begin
      slot_q <= slot_d;
    end
  end

  always_comb begin
    gen_arb_slot = slot_q;
    gen_arb_slot.enter = slot_enter_q && !enter_cancel;
  end

  assign gen_arb_withdraw = withdraw;

  // a pre-due access with its row open still owes its RD or WR
  assign cur_timer = timer_index(cur_q.bank);
  assign cur_hit_d = bank_gen_open_cmd_d[cur_timer] && (bank_gen_row_d[cur_timer] == cur_q.row);
  assign gen_ref_busy = ref_gen_owed && cur_valid_q && !finish && !cur_window_q && cur_hit_d;

  // start event to the monitor
  logic start_valid_q;
  bfy_class_e start_class_d;
  bfy_class_e start_class_q;

  // classify at the start against the bank state before this cycle
  assign start_timer = timer_index(start_acc.bank);
  assign start_hit = bank_gen_open[start_timer] && (bank_gen_row[start_timer] == start_acc.row);
  assign start_class_d = bfy_class_e'({start_acc.write, ref_gen_pending || !start_hit});

  // Register the event, so that no path runs from the port's access through the
  // row compare to the monitor. The monitor takes it as a start one cycle back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_class_q <= CLASS_OPEN_RD;
    end else if (start) begin
      start_class_q <= start_class_d;
    end
  end

  always_comb begin
    gen_mon_start.valid = start_valid_q;
    gen_mon_start.acc_class = start_class_q;
  end

  assign gen_port_acc_ready = ready_q;
  assign gen_regs_idle = (held_q == '0);

endmodule
