// Checker for bfy_bank_timer

module bfy_bank_timer_sva
  import bfy_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input bfy_timing_t                 cfg_timing,
    input logic                        regs_bank_init_start,
    input bfy_issue_t  [NUM_PHASE-1:0] sched_issue,
    input logic                        bank_gen_open,
    input logic        [    ROW_W-1:0] bank_gen_row,
    input logic                        bank_gen_open_d,
    input logic        [    ROW_W-1:0] bank_gen_row_d,
    input logic        [NUM_PHASE-1:0] bank_gen_act_ok_d,
    input logic        [NUM_PHASE-1:0] bank_gen_rdwr_ok_d,
    input logic        [NUM_PHASE-1:0] bank_gen_pre_ok_d,
    input logic                        bank_ref_pre_ok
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

  localparam int unsigned CLOCK_W = 40;
  localparam int unsigned SETTLE_W = 10;
  localparam logic [BANK_W-1:0] BANK_CODE = BANK_W'(BANK_INDEX);

  typedef logic [CLOCK_W-1:0] clock_t;

  // last command of each kind to this bank, in absolute DRAM clocks
  typedef struct packed {
    logic act_seen;
    clock_t act;
    logic pre_seen;
    clock_t pre;
    logic rd_seen;
    clock_t rd;
    logic wr_seen;
    clock_t wr;
    logic ref_seen;
    clock_t refresh;
    logic open;
    logic [ROW_W-1:0] row;
  } history_t;

  clock_t cycle_q;
  history_t history_q;
  history_t history_d;
  logic [SETTLE_W-1:0] settle_q;
  bfy_timing_t timing_q;
  clock_t act_from;
  clock_t col_from;
  clock_t pre_from;
  logic [NUM_PHASE-1:0] act_expect;
  logic [NUM_PHASE-1:0] col_expect;
  logic [NUM_PHASE-1:0] pre_expect;
  logic ref_pre_expect;
  logic act_on_open;
  logic col_on_closed;
  logic col_wrong_row;
  logic pre_on_closed;

  function automatic clock_t later(input clock_t first, input clock_t second);
    return (first > second) ? first : second;
  endfunction

  function automatic clock_t after(input logic seen, input clock_t at, input clock_t gap);
    return seen ? at + gap : '0;
  endfunction

  // count cycles and let checks settle after a timing change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      settle_q <= '0;
      timing_q <= '0;
    end else begin
      cycle_q  <= cycle_q + 1'b1;
      timing_q <= cfg_timing;
      if (timing_q != cfg_timing) begin
        settle_q <= '1;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // fold this cycle's issue bus into the history
  always_comb begin
    history_d = history_q;
    act_on_open = 1'b0;
    col_on_closed = 1'b0;
    col_wrong_row = 1'b0;
    pre_on_closed = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      clock_t now;
      logic   own;
      now = (cycle_q << PHASE_W) + clock_t'(p);
      own = sched_issue[p].valid && (sched_issue[p].bank == BANK_CODE);
      if (own && (sched_issue[p].cmd == CMD_ACT)) begin
        act_on_open = act_on_open || history_d.open;
        history_d.act_seen = 1'b1;
        history_d.act = now;
        history_d.open = 1'b1;
        history_d.row = sched_issue[p].row;
      end
      if (own && ((sched_issue[p].cmd == CMD_RD) || (sched_issue[p].cmd == CMD_WR))) begin
        col_on_closed = col_on_closed || !history_d.open;
        col_wrong_row = col_wrong_row || (history_d.row != sched_issue[p].row);
        if (sched_issue[p].cmd == CMD_RD) begin
          history_d.rd_seen = 1'b1;
          history_d.rd = now;
        end else begin
          history_d.wr_seen = 1'b1;
          history_d.wr = now;
        end
      end
      if (own && (sched_issue[p].cmd == CMD_PRE)) begin
        pre_on_closed = pre_on_closed || !history_d.open;
      end
      if ((own && (sched_issue[p].cmd == CMD_PRE))
          || (sched_issue[p].valid && (sched_issue[p].cmd == CMD_PREA))) begin
        history_d.pre_seen = 1'b1;
        history_d.pre = now;
        history_d.open = 1'b0;
      end
      if (sched_issue[p].valid && (sched_issue[p].cmd == CMD_REF)) begin
        history_d.ref_seen = 1'b1;
        history_d.refresh = now;
        history_d.open = 1'b0;
      end
    end
    if (regs_bank_init_start) begin
      history_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= history_d;
    end
  end

  // earliest legal clocks from the history, then the expected vectors
  always_comb begin
    act_from = later(
      after(
        history_d.pre_seen, history_d.pre, clock_t'(cfg_timing.t_rp)
      ),
      after(
        history_d.act_seen, history_d.act, clock_t'(cfg_timing.t_rc))
    );
    act_from =
        later(act_from, after(history_d.ref_seen, history_d.refresh, clock_t'(cfg_timing.t_rfc)));
    col_from = after(history_d.act_seen, history_d.act, clock_t'(cfg_timing.t_rcd));
    pre_from = later(
      after(
        history_d.act_seen, history_d.act, clock_t'(cfg_timing.t_ras)
      ),
      after(
        history_d.rd_seen, history_d.rd, clock_t'(cfg_timing.t_rtp))
    );
    pre_from = later(
      pre_from,
      after(
        history_d.wr_seen,
        history_d.wr,
        clock_t'(cfg_timing.cwl) + clock_t'(NUM_PHASE) + clock_t'(cfg_timing.t_wr))
    );
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      clock_t next_clock;
      next_clock = ((cycle_q + clock_t'(2)) << PHASE_W) + clock_t'(p);
      act_expect[p] = next_clock >= act_from;
      col_expect[p] = next_clock >= col_from;
      pre_expect[p] = next_clock >= pre_from;
    end
    ref_pre_expect = ((cycle_q + clock_t'(1)) << PHASE_W) >= pre_from;
  end

  // vectors equal the absolute-clock rules
  a_act_vector :
  assert property (@(posedge clk) disable iff (!checks_on)
      (settle_q != '0) || (bank_gen_act_ok_d == act_expect));

  a_rdwr_vector :
  assert property (@(posedge clk) disable iff (!checks_on)
      (settle_q != '0) || (bank_gen_rdwr_ok_d == col_expect));

  a_pre_vector :
  assert property (@(posedge clk) disable iff (!checks_on)
      (settle_q != '0) || (bank_gen_pre_ok_d == pre_expect));

  a_ref_pre :
  assert property (@(posedge clk) disable iff (!checks_on)
      (settle_q != '0) || (bank_ref_pre_ok == ref_pre_expect));

  // row state follows the commands
  a_open_now :
  assert property (@(posedge clk) disable iff (!checks_on) bank_gen_open == history_q.open);

  a_open_next :
  assert property (@(posedge clk) disable iff (!checks_on) bank_gen_open_d == history_d.open);

  a_row_now :
  assert property (@(posedge clk) disable iff (!checks_on)
      !history_q.open || (bank_gen_row == history_q.row));

  a_row_next :
  assert property (@(posedge clk) disable iff (!checks_on)
      !history_d.open || (bank_gen_row_d == history_d.row));

  // commands fit the row state
  a_act_idle :
  assert property (@(posedge clk) disable iff (!checks_on) !act_on_open);

  a_col_open :
  assert property (@(posedge clk) disable iff (!checks_on) !col_on_closed);

  a_col_row :
  assert property (@(posedge clk) disable iff (!checks_on) !col_wrong_row);

  a_pre_open :
  assert property (@(posedge clk) disable iff (!checks_on) !pre_on_closed);

endmodule

bind bfy_bank_timer bfy_bank_timer_sva #(.BANK_INDEX(BANK_INDEX)) u_bfy_bank_timer_sva (.*);
