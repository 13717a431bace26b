// Scheduler proof checker

module bfy_sched_formal_sva
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ,
    parameter int unsigned NUM_BG_P = NUM_BG,
    parameter int unsigned BANKS_PER_BG_P = BANKS_PER_BG,
    parameter int unsigned ENTRY_BOUND = bfy_formal_pkg::ENTRY_BOUND,
    parameter int unsigned MARK_CYCLES = bfy_formal_pkg::MARK_CYCLES,
    parameter int unsigned FIFO_BOUND = bfy_formal_pkg::FIFO_BOUND,
    parameter int unsigned ENTER_BOUND = bfy_formal_pkg::ENTER_BOUND,
    parameter int unsigned REFRESH_BOUND = bfy_formal_pkg::REFRESH_BOUND,
    parameter int unsigned SERVICE_BOUND = bfy_formal_pkg::SERVICE_BOUND,
    parameter int unsigned STEP_BOUND = bfy_formal_pkg::STEP_BOUND,
    localparam int unsigned NUM_BANK_P = NUM_BG_P * BANKS_PER_BG_P
) (
    input logic                                        clk,
    input logic                                        rst_n,
    // Only the bank and rank gaps are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_timing_t                                 cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ NUM_REQ_P-1:0][ NUM_BANK-1:0] cfg_part,
    input logic                                        regs_sched_init_start,
    input logic                                        sched_regs_init_done,
    input logic                                        sched_regs_ref_pending,
    input logic        [ NUM_REQ_P-1:0]                port_sched_acc_valid,
    input bfy_access_t [ NUM_REQ_P-1:0]                port_sched_acc,
    input logic        [ NUM_REQ_P-1:0]                sched_port_acc_ready,
    input bfy_issue_t  [ NUM_PHASE-1:0]                sched_issue,
    input bfy_slot_t   [ NUM_REQ_P-1:0]                gen_arb_slot,
    input logic        [ NUM_REQ_P-1:0]                gen_arb_withdraw,
    input bfy_issue_t  [ NUM_PHASE-1:0]                arb_rank_place,
    input logic        [  NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_act_ok,
    input logic        [  NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_rd_ok,
    input logic        [  NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_wr_ok,
    input logic        [NUM_BANK_P-1:0]                bank_gen_open_d,
    input logic        [NUM_BANK_P-1:0][    ROW_W-1:0] bank_gen_row_d,
    input logic        [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_act_ok_d,
    input logic        [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_rdwr_ok_d,
    input logic        [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_gen_pre_ok_d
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

  localparam int unsigned NUM_FAW = 4;
  localparam int unsigned LEDGER_DEPTH = 3;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned AGE_W = $clog2(ENTRY_BOUND + 2);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(ENTRY_BOUND + 1);
  localparam logic [AGE_W-1:0] AGE_BOUND = AGE_W'(ENTRY_BOUND);
  localparam logic [COUNT_W-1:0] LEDGER_FULL = COUNT_W'(LEDGER_DEPTH);
  localparam int unsigned GAP_W = T_LONG_W + 2;
  localparam int unsigned MARK_W = $clog2(MARK_CYCLES + 1);
  localparam int unsigned WAIT_W = $clog2(FIFO_BOUND + 2);
  localparam int unsigned IDLE_W = $clog2(ENTER_BOUND + 2);
  localparam int unsigned PEND_W = $clog2(REFRESH_BOUND + 2);
  localparam int unsigned SERVICE_W = $clog2(SERVICE_BOUND + 2);
  localparam logic [SERVICE_W-1:0] SERVICE_LIMIT = SERVICE_W'(SERVICE_BOUND + 1);
  localparam int unsigned STEP_W = $clog2(STEP_BOUND + 2);
  localparam logic [STEP_W-1:0] STEP_LIMIT = STEP_W'(STEP_BOUND + 1);

  typedef logic [GAP_W-1:0] gap_t;

  // Refresh engine states, numbered as in bfy_refresh. The state register is
  // read by its hierarchical name, like the other scheduler state below.
  localparam logic [3:0] REF_IDLE = 4'd0;
  localparam logic [3:0] REF_MRS = 4'd4;
  localparam logic [3:0] REF_ZQ_WAIT = 4'd6;
  localparam logic [3:0] REF_RUN = 4'd8;
  localparam logic [3:0] REF_DRAIN = 4'd9;
  localparam logic [3:0] REF_PREA = 4'd10;
  localparam logic [3:0] REF_REF = 4'd11;
  localparam logic [3:0] REF_RFC_WAIT = 4'd12;
  logic init_done_q;
  logic [3:0] refresh_state;

  // last command of one kind, as the cycles back to it and the phase it took
  typedef struct packed {
    logic [MARK_W-1:0]  cycles;
    logic [PHASE_W-1:0] phase;
  } mark_t;

  localparam mark_t NEVER = '{cycles: MARK_W'(MARK_CYCLES), phase: '0};
  localparam gap_t MARK_REACH = gap_t'(NUM_PHASE * MARK_CYCLES - (NUM_PHASE - 1));

  typedef enum logic [1:0] {
    KIND_NONE = 2'd0,
    KIND_ACT  = 2'd1,
    KIND_COL  = 2'd2,
    KIND_PRE  = 2'd3
  } kind_e;

  typedef struct packed {
    mark_t            act;
    mark_t            pre;
    mark_t            rd;
    mark_t            wr;
    logic             open;
    logic [ROW_W-1:0] row;
  } bank_track_t;

  typedef struct packed {
    mark_t act;
    mark_t rdwr;
    mark_t wr;
  } group_track_t;

  typedef struct packed {
    mark_t               rd;
    mark_t               refresh;
    mark_t [NUM_FAW-1:0] faw;
  } rank_track_t;

  // one accepted access, waiting for its RD or WR
  typedef struct packed {
    logic                   write;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_BURST_W-1:0] col;
    logic [BUF_IDX_W-1:0]   buf_idx;
    logic [AGE_W-1:0]       age;
  } ledger_entry_t;

  localparam bank_track_t BANK_IDLE = '{
      act: NEVER,
      pre: NEVER,
      rd: NEVER,
      wr: NEVER,
      open: 1'b0,
      row: '0
  };
  localparam group_track_t GROUP_IDLE = '{act: NEVER, rdwr: NEVER, wr: NEVER};
  localparam rank_track_t RANK_IDLE = '{rd: NEVER, refresh: NEVER, faw: '{default: NEVER}};

  // timing gaps in clocks
  gap_t gap_rcd;
  gap_t gap_rp;
  gap_t gap_ras;
  gap_t gap_rc;
  gap_t gap_rrd_s;
  gap_t gap_rrd_l;
  gap_t gap_faw;
  gap_t gap_ccd_s;
  gap_t gap_ccd_l;
  gap_t gap_wtr_s;
  gap_t gap_wtr_l;
  gap_t gap_wr_rec;
  gap_t gap_rtp;
  gap_t gap_rtw;
  gap_t gap_rfc;
  logic window_fits;

  // timing trackers
  bank_track_t [NUM_BANK_P-1:0] bank_q;
  bank_track_t [NUM_BANK_P-1:0] bank_d;
  group_track_t [NUM_BG_P-1:0] group_q;
  group_track_t [NUM_BG_P-1:0] group_d;
  rank_track_t rank_q;
  rank_track_t rank_d;
  logic [NUM_PHASE-1:0] act_bank_bad;
  logic [NUM_PHASE-1:0] act_rank_bad;
  logic [NUM_PHASE-1:0] col_bank_bad;
  logic [NUM_PHASE-1:0] col_rank_bad;
  logic [NUM_PHASE-1:0] pre_bad;
  logic [NUM_PHASE-1:0] prea_bad;
  logic [NUM_PHASE-1:0] ref_bad;
  logic [NUM_PHASE-1:0] phase_open;
  logic [NUM_PHASE-1:0][ROW_W-1:0] phase_row;

  // timer vectors against the trackers
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_vector_bad;
  logic [NUM_PHASE-1:0] place_bad;
  logic place_twice;
  logic [NUM_BANK_P-1:0][NUM_PHASE-1:0] bank_vector_bad;
  logic [NUM_BANK_P-1:0] bank_state_bad;

  // issue bus per requestor
  logic [NUM_PHASE-1:0] owner_bad;
  logic [NUM_REQ_P-1:0] issued;
  logic [NUM_REQ_P-1:0] issued_twice;
  logic [NUM_REQ_P-1:0][PHASE_W-1:0] issued_phase;
  bfy_issue_t [NUM_REQ_P-1:0] issued_cmd;

  // slots as seen from the entry events
  logic [NUM_REQ_P-1:0] enter;
  logic [NUM_REQ_P-1:0] held_q;
  bfy_slot_t [NUM_REQ_P-1:0] held_slot_q;
  logic [NUM_REQ_P-1:0] slot_match;
  logic [NUM_REQ_P-1:0] live;
  kind_e [NUM_REQ_P-1:0] live_kind;
  logic [NUM_REQ_P-1:0] live_prev_q;
  kind_e [NUM_REQ_P-1:0] kind_prev_q;
  logic [NUM_REQ_P-1:0][NUM_REQ_P-1:0] older_d;
  logic [NUM_REQ_P-1:0][NUM_REQ_P-1:0] older_q;
  logic [NUM_PHASE-1:0] order_bad;
  logic [NUM_REQ_P-1:0] entered_prev_q;
  logic [NUM_REQ_P-1:0] slot_bank_bad;
  logic [NUM_REQ_P-1:0] enter_owned;
  logic [NUM_REQ_P-1:0] enter_matches_head;
  logic [NUM_REQ_P-1:0] quiet_bad;

  // ledger of accepted accesses
  ledger_entry_t [NUM_REQ_P-1:0][LEDGER_DEPTH-1:0] ledger_q;
  ledger_entry_t [NUM_REQ_P-1:0][LEDGER_DEPTH-1:0] ledger_d;
  logic [NUM_REQ_P-1:0][COUNT_W-1:0] count_q;
  logic [NUM_REQ_P-1:0][COUNT_W-1:0] count_d;
  logic [NUM_REQ_P-1:0] accept;
  logic [NUM_REQ_P-1:0] retire;
  logic [NUM_REQ_P-1:0] column_bad;
  logic [NUM_REQ_P-1:0] row_cmd_bad;

  // waits of each step
  logic [NUM_REQ_P-1:0][WAIT_W-1:0] fifo_wait_q;
  logic [NUM_REQ_P-1:0][IDLE_W-1:0] idle_q;
  logic [PEND_W-1:0] pending_q;
  logic [NUM_REQ_P-1:0][SERVICE_W-1:0] service_q;
  logic [NUM_REQ_P-1:0] queue_bad;
  logic [NUM_REQ_P-1:0] head_start;
  logic [NUM_REQ_P-1:0][STEP_W-1:0] step_q;
  logic [NUM_REQ_P-1:0][SERVICE_W-1:0] held_pending_q;
  logic [NUM_REQ_P-1:0][1:0] row_cmds_q;
  logic [NUM_REQ_P-1:0][1:0] refreshes_q;
  logic [NUM_REQ_P-1:0][1:0] preas_q;
  logic [NUM_REQ_P-1:0] row_open_q;
  logic [NUM_REQ_P-1:0] row_closed_q;
  logic [NUM_REQ_P-1:0] service_bad;
  logic [NUM_REQ_P-1:0][15:0] service_clause_bad;
  logic pending_prev_q;
  logic prea_on_bus;

  // port environment
  logic [NUM_REQ_P-1:0] acc_legal;

  function automatic gap_t larger(input gap_t first, input gap_t second);
    return (first > second) ? first : second;
  endfunction

  // a command at this phase comes less than gap clocks after the mark
  function automatic logic short(input mark_t mark, input logic [PHASE_W-1:0] phase,
                                 input gap_t gap);
    return (gap_t'({mark.cycles, 2'b00}) + gap_t'(phase)) < (gap + gap_t'(mark.phase));
  endfunction

  function automatic mark_t now(input logic [PHASE_W-1:0] phase);
    return '{cycles: '0, phase: phase};
  endfunction

  function automatic mark_t age(input mark_t mark);
    mark_t older;
    older = mark;
    if (mark.cycles != MARK_W'(MARK_CYCLES)) begin
      older.cycles = mark.cycles + 1'b1;
    end
    return older;
  endfunction

  function automatic logic bank_exists(input logic [BANK_W-1:0] code);
    return (32'(code[BANK_W-1:BA_W]) < NUM_BG_P) && (32'(code[BA_W-1:0]) < BANKS_PER_BG_P);
  endfunction

  // bank code {BG, BA} of tracker b, numbered group-major as in the scheduler
  function automatic logic [BANK_W-1:0] bank_code(input int unsigned b);
    return BANK_W'((b / BANKS_PER_BG_P) * BANKS_PER_BG + (b % BANKS_PER_BG_P));
  endfunction

  function automatic kind_e kind_of(input bfy_cmd_e cmd);
    case (cmd)
      CMD_ACT: return KIND_ACT;
      CMD_RD, CMD_WR: return KIND_COL;
      CMD_PRE: return KIND_PRE;
      default: return KIND_NONE;
    endcase
  endfunction

  // Gaps from the configuration. A mark stops ageing once every gap has run out, so
  // the longest gap must fit in its reach.
  always_comb begin
    gap_t limit;
    gap_rcd = gap_t'(cfg_timing.t_rcd);
    gap_rp = gap_t'(cfg_timing.t_rp);
    gap_ras = gap_t'(cfg_timing.t_ras);
    gap_rc = gap_t'(cfg_timing.t_rc);
    gap_rrd_s = gap_t'(cfg_timing.t_rrd_s);
    gap_rrd_l = gap_t'(cfg_timing.t_rrd_l);
    gap_faw = gap_t'(cfg_timing.t_faw);
    gap_ccd_s = gap_t'(cfg_timing.t_ccd_s);
    gap_ccd_l = gap_t'(cfg_timing.t_ccd_l);
    gap_wtr_s = gap_t'(cfg_timing.cwl) + gap_t'(NUM_PHASE) + gap_t'(cfg_timing.t_wtr_s);
    gap_wtr_l = gap_t'(cfg_timing.cwl) + gap_t'(NUM_PHASE) + gap_t'(cfg_timing.t_wtr_l);
    gap_wr_rec = gap_t'(cfg_timing.cwl) + gap_t'(NUM_PHASE) + gap_t'(cfg_timing.t_wr);
    gap_rtp = gap_t'(cfg_timing.t_rtp);
    gap_rtw = gap_t'(cfg_timing.t_rtw);
    gap_rfc = gap_t'(cfg_timing.t_rfc);
    limit = larger(gap_rc, larger(gap_rfc, larger(gap_wr_rec, larger(gap_wtr_l, gap_faw))));
    limit = larger(limit, larger(gap_ras, larger(gap_rtw, larger(gap_rrd_l, gap_ccd_l))));
    limit = larger(limit, larger(gap_rcd, larger(gap_rp, larger(gap_rtp, gap_wtr_s))));
    limit = larger(limit, larger(gap_rrd_s, gap_ccd_s));
    window_fits = (limit <= MARK_REACH);
  end

  // walk the four phases in clock order, check each command, then record it
  always_comb begin
    bank_d = bank_q;
    group_d = group_q;
    rank_d = rank_q;
    act_bank_bad = '0;
    act_rank_bad = '0;
    col_bank_bad = '0;
    col_rank_bad = '0;
    pre_bad = '0;
    prea_bad = '0;
    ref_bad = '0;
    phase_open = '0;
    phase_row = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic valid;
      bfy_cmd_e cmd;
      logic [BANK_W-1:0] code;
      logic [BG_W-1:0] group;
      logic [PHASE_W-1:0] phase;
      valid = sched_issue[p].valid;
      cmd   = sched_issue[p].cmd;
      code  = sched_issue[p].bank;
      group = code[BANK_W-1:BA_W];
      phase = PHASE_W'(p);

      // a bank that is not built fails every check
      if (valid && (kind_of(cmd) != KIND_NONE) && !bank_exists(code)) begin
        act_bank_bad[p] = (cmd == CMD_ACT);
        col_bank_bad[p] = (kind_of(cmd) == KIND_COL);
        pre_bad[p] = (cmd == CMD_PRE);
      end

      // own bank
      for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
        if (valid && (code == bank_code(b))) begin
          phase_open[p] = bank_d[b].open;
          phase_row[p]  = bank_d[b].row;
          if (cmd == CMD_ACT) begin
            act_bank_bad[p] = bank_d[b].open || short(bank_d[b].pre, phase, gap_rp) ||
                short(bank_d[b].act, phase, gap_rc) || short(rank_d.refresh, phase, gap_rfc);
            bank_d[b].act = now(phase);
            bank_d[b].open = 1'b1;
            bank_d[b].row = sched_issue[p].row;
          end
          if (kind_of(cmd) == KIND_COL) begin
            col_bank_bad[p] = !bank_d[b].open || short(bank_d[b].act, phase, gap_rcd);
            if (cmd == CMD_RD) begin
              bank_d[b].rd = now(phase);
            end else begin
              bank_d[b].wr = now(phase);
            end
          end
          if (cmd == CMD_PRE) begin
            pre_bad[p] = short(bank_d[b].act, phase, gap_ras) ||
                short(bank_d[b].rd, phase, gap_rtp) || short(bank_d[b].wr, phase, gap_wr_rec);
            bank_d[b].pre = now(phase);
            bank_d[b].open = 1'b0;
          end
        end
      end

      // own and other bank groups, and the rank
      for (int unsigned g = 0; g < NUM_BG_P; g++) begin
        logic same;
        same = (32'(group) == g);
        if (valid && (cmd == CMD_ACT)) begin
          act_rank_bad[p] = act_rank_bad[p] ||
              short(group_d[g].act, phase, same ? gap_rrd_l : gap_rrd_s);
        end
        if (valid && (cmd == CMD_RD)) begin
          col_rank_bad[p] = col_rank_bad[p] ||
              short(group_d[g].rdwr, phase, same ? gap_ccd_l : gap_ccd_s) ||
              short(group_d[g].wr, phase, same ? gap_wtr_l : gap_wtr_s);
        end
        if (valid && (cmd == CMD_WR)) begin
          col_rank_bad[p] = col_rank_bad[p] ||
              short(group_d[g].rdwr, phase, same ? gap_ccd_l : gap_ccd_s);
        end
      end
      if (valid && (cmd == CMD_ACT)) begin
        act_rank_bad[p] = act_rank_bad[p] || short(rank_d.faw[NUM_FAW-1], phase, gap_faw);
      end
      if (valid && (cmd == CMD_WR)) begin
        col_rank_bad[p] = col_rank_bad[p] || short(rank_d.rd, phase, gap_rtw);
      end

      for (int unsigned g = 0; g < NUM_BG_P; g++) begin
        if (valid && (32'(group) == g)) begin
          if (cmd == CMD_ACT) begin
            group_d[g].act = now(phase);
          end
          if (kind_of(cmd) == KIND_COL) begin
            group_d[g].rdwr = now(phase);
          end
          if (cmd == CMD_WR) begin
            group_d[g].wr = now(phase);
          end
        end
      end
      if (valid && (cmd == CMD_ACT)) begin
        for (int unsigned k = NUM_FAW - 1; k > 0; k--) begin
          rank_d.faw[k] = rank_d.faw[k-1];
        end
        rank_d.faw[0] = now(phase);
      end
      if (valid && (cmd == CMD_RD)) begin
        rank_d.rd = now(phase);
      end

      // PREA and REF cover every bank
      if (valid && (cmd == CMD_PREA)) begin
        for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
          prea_bad[p] = prea_bad[p] || short(bank_d[b].act, phase, gap_ras) ||
              short(bank_d[b].rd, phase, gap_rtp) || short(bank_d[b].wr, phase, gap_wr_rec);
          bank_d[b].pre = now(phase);
          bank_d[b].open = 1'b0;
        end
      end
      if (valid && (cmd == CMD_REF)) begin
        ref_bad[p] = short(rank_d.refresh, phase, gap_rfc);
        for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
          ref_bad[p] = ref_bad[p] || bank_d[b].open || short(bank_d[b].pre, phase, gap_rp);
        end
        rank_d.refresh = now(phase);
      end
    end

    // one cycle passes
    for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
      bank_d[b].act = age(bank_d[b].act);
      bank_d[b].pre = age(bank_d[b].pre);
      bank_d[b].rd  = age(bank_d[b].rd);
      bank_d[b].wr  = age(bank_d[b].wr);
    end
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      group_d[g].act  = age(group_d[g].act);
      group_d[g].rdwr = age(group_d[g].rdwr);
      group_d[g].wr   = age(group_d[g].wr);
    end
    rank_d.rd = age(rank_d.rd);
    rank_d.refresh = age(rank_d.refresh);
    for (int unsigned k = 0; k < NUM_FAW; k++) begin
      rank_d.faw[k] = age(rank_d.faw[k]);
    end

    // initialization resets the DRAM and every bank with it
    if (regs_sched_init_start) begin
      bank_d  = '{default: BANK_IDLE};
      group_d = '{default: GROUP_IDLE};
      rank_d  = RANK_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q  <= '{default: BANK_IDLE};
      group_q <= '{default: GROUP_IDLE};
      rank_q  <= RANK_IDLE;
    end else begin
      bank_q  <= bank_d;
      group_q <= group_d;
      rank_q  <= rank_d;
    end
  end

  // The rank vectors of this cycle cover a placement now, on DFI in the next
  // cycle, against every command on DFI up to this one.
  always_comb begin
    rank_vector_bad = '0;
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      for (int unsigned p = 0; p < NUM_PHASE; p++) begin
        logic [PHASE_W-1:0] phase;
        logic act_short;
        logic rd_short;
        logic wr_short;
        phase = PHASE_W'(p);
        act_short = short(rank_d.faw[NUM_FAW-1], phase, gap_faw);
        rd_short = 1'b0;
        wr_short = short(rank_d.rd, phase, gap_rtw);
        for (int unsigned h = 0; h < NUM_BG_P; h++) begin
          act_short = act_short || short(group_d[h].act, phase, (h == g) ? gap_rrd_l : gap_rrd_s);
          rd_short = rd_short || short(group_d[h].rdwr, phase, (h == g) ? gap_ccd_l : gap_ccd_s) ||
              short(group_d[h].wr, phase, (h == g) ? gap_wtr_l : gap_wtr_s);
          wr_short = wr_short || short(group_d[h].rdwr, phase, (h == g) ? gap_ccd_l : gap_ccd_s);
        end
        rank_vector_bad[g][p] = (rank_arb_act_ok[g][p] && act_short)
            || (rank_arb_rd_ok[g][p] && rd_short) || (rank_arb_wr_ok[g][p] && wr_short);
      end
    end
  end

  // every placement takes a phase its rank vector allows, one per kind and cycle
  always_comb begin
    int unsigned acts;
    int unsigned columns;
    acts = 0;
    columns = 0;
    place_bad = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic valid;
      bfy_cmd_e cmd;
      logic [BG_W-1:0] group;
      valid = arb_rank_place[p].valid;
      cmd   = arb_rank_place[p].cmd;
      group = arb_rank_place[p].bank[BANK_W-1:BA_W];
      if (valid && ((cmd == CMD_ACT) || (kind_of(cmd) == KIND_COL))) begin
        place_bad[p] = (32'(group) >= NUM_BG_P);
        for (int unsigned g = 0; g < NUM_BG_P; g++) begin
          if (32'(group) == g) begin
            place_bad[p] = ((cmd == CMD_ACT) && !rank_arb_act_ok[g][p])
                || ((cmd == CMD_RD) && !rank_arb_rd_ok[g][p])
                || ((cmd == CMD_WR) && !rank_arb_wr_ok[g][p]);
          end
        end
      end
      if (valid && (cmd == CMD_ACT)) begin
        acts++;
      end
      if (valid && (kind_of(cmd) == KIND_COL)) begin
        columns++;
      end
    end
    place_twice = (acts > 1) || (columns > 1);
  end

  // The bank vectors of this cycle cover an entry in the next cycle, on DFI one
  // cycle later, so the trackers age once more.
  always_comb begin
    bank_vector_bad = '0;
    bank_state_bad  = '0;
    for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
      mark_t act_next;
      mark_t pre_next;
      mark_t rd_next;
      mark_t wr_next;
      mark_t refresh_next;
      act_next = age(bank_d[b].act);
      pre_next = age(bank_d[b].pre);
      rd_next = age(bank_d[b].rd);
      wr_next = age(bank_d[b].wr);
      refresh_next = age(rank_d.refresh);
      for (int unsigned p = 0; p < NUM_PHASE; p++) begin
        logic [PHASE_W-1:0] phase;
        logic act_short;
        logic col_short;
        logic pre_short;
        phase = PHASE_W'(p);
        act_short = short(pre_next, phase, gap_rp) || short(act_next, phase, gap_rc) ||
            short(refresh_next, phase, gap_rfc);
        col_short = short(act_next, phase, gap_rcd);
        pre_short = short(act_next, phase, gap_ras) || short(rd_next, phase, gap_rtp) ||
            short(wr_next, phase, gap_wr_rec);
        bank_vector_bad[b][p] = (bank_gen_act_ok_d[b][p] && act_short)
            || (bank_gen_rdwr_ok_d[b][p] && col_short) || (bank_gen_pre_ok_d[b][p] && pre_short);
      end
      bank_state_bad[b] = (bank_gen_open_d[b] != bank_d[b].open)
          || (bank_d[b].open && (bank_gen_row_d[b] != bank_d[b].row));
    end
  end

  // sort the issue bus by requestor
  always_comb begin
    owner_bad = '0;
    issued = '0;
    issued_twice = '0;
    issued_phase = '0;
    issued_cmd = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      if (sched_issue[p].valid && (kind_of(sched_issue[p].cmd) != KIND_NONE)) begin
        owner_bad[p] = (32'(sched_issue[p].req) >= NUM_REQ_P) || !bank_exists(sched_issue[p].bank);
        for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
          if (32'(sched_issue[p].req) == r) begin
            owner_bad[p] = owner_bad[p] || !cfg_part[r][sched_issue[p].bank];
            issued_twice[r] = issued_twice[r] || issued[r];
            issued[r] = 1'b1;
            issued_phase[r] = PHASE_W'(p);
            issued_cmd[r] = sched_issue[p];
          end
        end
      end
    end
  end

  // follow each slot from its entry to DFI or its withdrawal
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      enter[r] = gen_arb_slot[r].enter;
      slot_match[r] = (issued_cmd[r].cmd == held_slot_q[r].cmd)
          && (issued_cmd[r].bank == held_slot_q[r].bank) && (issued_cmd[r].row == held_slot_q[r].row)
          && (issued_cmd[r].col == held_slot_q[r].col)
          && (issued_cmd[r].buf_idx == held_slot_q[r].buf_idx);
      live[r] = ((held_q[r] && !issued[r]) || enter[r]) && !gen_arb_withdraw[r];
      live_kind[r] = enter[r] ? kind_of(gen_arb_slot[r].cmd) : kind_of(held_slot_q[r].cmd);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_slot_q <= '0;
      entered_prev_q <= '0;
      live_prev_q <= '0;
      kind_prev_q <= '{default: KIND_NONE};
    end else begin
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        held_q[r] <= enter[r] || (held_q[r] && !issued[r] && !gen_arb_withdraw[r]);
        if (enter[r]) begin
          held_slot_q[r] <= gen_arb_slot[r];
        end
      end
      entered_prev_q <= enter;
      live_prev_q <= live;
      kind_prev_q <= live_kind;
    end
  end

  // Age relation from the entry events, row i marks the slots older than slot i.
  // Entries of one cycle order by entry phase, then by requestor.
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      for (int unsigned j = 0; j < NUM_REQ_P; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (enter[i]) begin
          older_d[i][j] = (held_q[j] && !issued[j]) || (enter[j] &&
              ((gen_arb_slot[j].enter_phase < gen_arb_slot[i].enter_phase) ||
               ((gen_arb_slot[j].enter_phase == gen_arb_slot[i].enter_phase) && (j < i))));
        end else if (enter[j]) begin
          older_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // A command on DFI was placed in the previous cycle. No slot of its kind that
  // was older then may still wait, unless it went at an earlier phase.
  always_comb begin
    order_bad = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
        if (issued[i] && (issued_phase[i] == PHASE_W'(p))) begin
          for (int unsigned j = 0; j < NUM_REQ_P; j++) begin
            if ((j != i) && live_prev_q[j] && older_q[i][j] && (kind_prev_q[j] == kind_of(
                    issued_cmd[i].cmd
                )) && !(issued[j] && (issued_phase[j] < PHASE_W'(p)))) begin
              order_bad[p] = 1'b1;
            end
          end
        end
      end
    end
  end

  // An entering command takes its age from its entry clock, so its own bank must
  // allow it there, and a waiting one stays legal from phase 0 of the next cycle.
  // Phase q of cycle x is on DFI at the tracker state of cycle x + 1.
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      bfy_cmd_e cmd;
      logic [BANK_W-1:0] code;
      logic [ROW_W-1:0] row;
      logic [PHASE_W-1:0] q;
      cmd = enter[r] ? gen_arb_slot[r].cmd : held_slot_q[r].cmd;
      code = enter[r] ? gen_arb_slot[r].bank : held_slot_q[r].bank;
      row = enter[r] ? gen_arb_slot[r].row : held_slot_q[r].row;
      q = enter[r] ? gen_arb_slot[r].enter_phase : '0;
      slot_bank_bad[r] = !bank_exists(code);
      for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
        if (code == bank_code(b)) begin
          case (cmd)
            CMD_ACT: begin
              slot_bank_bad[r] = bank_d[b].open || short(bank_d[b].pre, q, gap_rp) ||
                  short(bank_d[b].act, q, gap_rc) || short(rank_d.refresh, q, gap_rfc);
            end
            CMD_RD, CMD_WR: begin
              slot_bank_bad[r] = !bank_d[b].open || (bank_d[b].row != row) ||
                  short(bank_d[b].act, q, gap_rcd);
            end
            CMD_PRE: begin
              slot_bank_bad[r] = !bank_d[b].open || short(bank_d[b].act, q, gap_ras) ||
                  short(bank_d[b].rd, q, gap_rtp) || short(bank_d[b].wr, q, gap_wr_rec);
            end
            default: begin
              slot_bank_bad[r] = 1'b1;
            end
          endcase
        end
      end
    end
  end

  // no other command reaches the bank of a waiting slot
  always_comb begin
    quiet_bad = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic valid;
      bfy_cmd_e cmd;
      valid = sched_issue[p].valid;
      cmd   = sched_issue[p].cmd;
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        if (valid && held_q[r] && !(issued[r] && (issued_phase[r] == PHASE_W'(p)))) begin
          if ((cmd == CMD_PREA) || (cmd == CMD_REF) || ((kind_of(
                  cmd
              ) != KIND_NONE) && (sched_issue[p].bank == held_slot_q[r].bank))) begin
            quiet_bad[r] = 1'b1;
          end
        end
      end
    end
  end

  // ledger checks against the oldest accepted access
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      // The age of the head is read by the progress check alone.
      /* verilator lint_off UNUSEDSIGNAL */
      ledger_entry_t head;
      /* verilator lint_on UNUSEDSIGNAL */
      head = ledger_q[r][0];
      accept[r] = port_sched_acc_valid[r] && sched_port_acc_ready[r];
      retire[r] = issued[r] && (kind_of(issued_cmd[r].cmd) == KIND_COL);
      column_bad[r] = retire[r] && ((count_q[r] == '0)
          || (head.write != (issued_cmd[r].cmd == CMD_WR)) || (head.bank != issued_cmd[r].bank)
          || (head.col != issued_cmd[r].col) || (head.buf_idx != issued_cmd[r].buf_idx)
          || !phase_open[issued_phase[r]] || (phase_row[issued_phase[r]] != head.row));
      row_cmd_bad[r] = 1'b0;
      if (issued[r] && (issued_cmd[r].cmd == CMD_ACT)) begin
        row_cmd_bad[r] = (count_q[r] == '0) || (head.bank != issued_cmd[r].bank)
            || (head.row != issued_cmd[r].row);
      end
      if (issued[r] && (issued_cmd[r].cmd == CMD_PRE)) begin
        row_cmd_bad[r] = (count_q[r] == '0) || (head.bank != issued_cmd[r].bank)
            || !phase_open[issued_phase[r]] || (phase_row[issued_phase[r]] == head.row);
      end
    end
  end

  // an entering command belongs to the oldest accepted access of its requestor
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      enter_owned[r] = bank_exists(gen_arb_slot[r].bank) && cfg_part[r][gen_arb_slot[r].bank];
      enter_matches_head[r] = (count_q[r] != '0) && (gen_arb_slot[r].bank == ledger_q[r][0].bank)
          && (gen_arb_slot[r].row == ledger_q[r][0].row)
          && (gen_arb_slot[r].col == ledger_q[r][0].col)
          && (gen_arb_slot[r].buf_idx == ledger_q[r][0].buf_idx)
          && ((gen_arb_slot[r].cmd == CMD_RD) || (gen_arb_slot[r].cmd == CMD_WR)
              ? ((gen_arb_slot[r].cmd == CMD_WR) == ledger_q[r][0].write) : 1'b1);
    end
  end

  // retire the head at its RD or WR, age the rest, append the accepted access
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      ledger_d[r] = ledger_q[r];
      count_d[r]  = count_q[r];
      if (retire[r] && (count_d[r] != '0)) begin
        for (int unsigned k = 0; k + 1 < LEDGER_DEPTH; k++) begin
          ledger_d[r][k] = ledger_d[r][k+1];
        end
        count_d[r] = count_d[r] - 1'b1;
      end
      for (int unsigned k = 0; k < LEDGER_DEPTH; k++) begin
        if (ledger_d[r][k].age != AGE_LIMIT) begin
          ledger_d[r][k].age = ledger_d[r][k].age + 1'b1;
        end
      end
      if (accept[r] && (count_d[r] != LEDGER_FULL)) begin
        ledger_d[r][count_d[r]] = '{
            write: port_sched_acc[r].write,
            bank: port_sched_acc[r].bank,
            row: port_sched_acc[r].row,
            col: port_sched_acc[r].col,
            buf_idx: port_sched_acc[r].buf_idx,
            age: AGE_W'(1)
        };
        count_d[r] = count_d[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ledger_q <= '0;
      count_q  <= '0;
    end else begin
      ledger_q <= ledger_d;
      count_q  <= count_d;
    end
  end

  // Count the cycles a slot waits in the FIFO, the cycles a requestor with an
  // access has no command in the FIFO, and the cycles a refresh is pending. The
  // second count stands still while a refresh is pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wait_q <= '0;
      idle_q <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        if (held_q[r] && !issued[r] && !gen_arb_withdraw[r]) begin
          if (fifo_wait_q[r] != WAIT_W'(FIFO_BOUND + 1)) begin
            fifo_wait_q[r] <= fifo_wait_q[r] + 1'b1;
          end
        end else begin
          fifo_wait_q[r] <= '0;
        end
        if ((count_q[r] == '0) || held_q[r] || enter[r] || issued[r]) begin
          idle_q[r] <= '0;
        end else if (!sched_regs_ref_pending) begin
          if (idle_q[r] != IDLE_W'(ENTER_BOUND + 1)) begin
            idle_q[r] <= idle_q[r] + 1'b1;
          end
        end
      end
      if (!sched_regs_ref_pending) begin
        pending_q <= '0;
      end else if (pending_q != PEND_W'(REFRESH_BOUND + 1)) begin
        pending_q <= pending_q + 1'b1;
      end
    end
  end

  // Count the cycles since the oldest access became the oldest, which is when
  // its generator starts it.
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      head_start[r] = (count_d[r] != '0) && ((count_q[r] == '0) || retire[r]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        if (count_d[r] == '0) begin
          service_q[r] <= '0;
        end else if (head_start[r]) begin
          service_q[r] <= SERVICE_W'(1);
        end else if (service_q[r] != SERVICE_LIMIT) begin
          service_q[r] <= service_q[r] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    prea_on_bus = 1'b0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      prea_on_bus = prea_on_bus || (sched_issue[p].valid && (sched_issue[p].cmd == CMD_PREA));
    end
  end

  // Split the service of the oldest access into steps. A step ends at each own
  // command on DFI and at each refresh, and counts only cycles without a refresh
  // pending. The row commands, the refreshes and the pending cycles of the
  // service are counted too, and the flags record what the last own row command
  // or refresh left in the access's bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      held_pending_q <= '0;
      row_cmds_q <= '0;
      refreshes_q <= '0;
      preas_q <= '0;
      row_open_q <= '0;
      row_closed_q <= '0;
      pending_prev_q <= 1'b0;
    end else begin
      pending_prev_q <= sched_regs_ref_pending;
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        logic new_refresh;
        logic row_issued;
        new_refresh = sched_regs_ref_pending && !pending_prev_q;
        row_issued = issued[r] && (kind_of(issued_cmd[r].cmd) != KIND_COL);
        if ((count_d[r] == '0) || head_start[r]) begin
          step_q[r] <= STEP_W'(!sched_regs_ref_pending);
          held_pending_q[r] <= SERVICE_W'(sched_regs_ref_pending);
          row_cmds_q[r] <= '0;
          refreshes_q[r] <= 2'(sched_regs_ref_pending);
          preas_q[r] <= '0;
          row_open_q[r] <= 1'b0;
          row_closed_q[r] <= 1'b0;
        end else begin
          if (issued[r] || sched_regs_ref_pending) begin
            step_q[r] <= STEP_W'(!sched_regs_ref_pending);
          end else if (step_q[r] != STEP_LIMIT) begin
            step_q[r] <= step_q[r] + 1'b1;
          end
          if (sched_regs_ref_pending && (held_pending_q[r] != SERVICE_LIMIT)) begin
            held_pending_q[r] <= held_pending_q[r] + 1'b1;
          end
          if (row_issued && (row_cmds_q[r] != 2'd3)) begin
            row_cmds_q[r] <= row_cmds_q[r] + 1'b1;
          end
          if (new_refresh && (refreshes_q[r] != 2'd3)) begin
            refreshes_q[r] <= refreshes_q[r] + 1'b1;
          end
          if (row_issued) begin
            row_open_q[r] <= (issued_cmd[r].cmd == CMD_ACT);
            row_closed_q[r] <= (issued_cmd[r].cmd == CMD_PRE);
          end
          if (prea_on_bus && (preas_q[r] != 2'd3)) begin
            preas_q[r] <= preas_q[r] + 1'b1;
          end
          if (prea_on_bus) begin
            row_open_q[r] <= 1'b0;
            row_closed_q[r] <= 1'b1;
          end
        end
      end
    end
  end

  // The service count splits into pending cycles, finished steps and the step
  // in progress, which is the wait for entry and then the wait in the FIFO. An
  // access needs at most PRE and ACT before its RD or WR, and one more ACT after
  // a refresh, and at most one refresh falls into a service.
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      int unsigned needed;
      logic bank_open;
      logic [ROW_W-1:0] bank_row;
      bank_open = 1'b0;
      bank_row = '0;
      for (int unsigned b = 0; b < NUM_BANK_P; b++) begin
        if (ledger_q[r][0].bank == bank_code(b)) begin
          bank_open = bank_q[b].open;
          bank_row  = bank_q[b].row;
        end
      end
      needed = row_open_q[r] ? 0 : (row_closed_q[r] ? 1 : 2);
      service_bad[r] = 1'b0;
      service_clause_bad[r] = '0;
      if (count_q[r] != '0) begin
        service_clause_bad[r][0] = (32'(step_q[r]) > STEP_BOUND);
        service_clause_bad[r][1] = (refreshes_q[r] > 2'd1);
        service_clause_bad[r][2] = (!sched_regs_ref_pending && !held_q[r]
            && (32'(step_q[r]) > 32'(idle_q[r]) + 1));
        service_clause_bad[r][3] = (!sched_regs_ref_pending && held_q[r]
                && (32'(step_q[r]) > 32'(fifo_wait_q[r]) + ENTER_BOUND + 2));
        service_clause_bad[r][4] = (32'(held_pending_q[r]) > REFRESH_BOUND + 1);
        service_clause_bad[r][5] = (sched_regs_ref_pending
            && (32'(held_pending_q[r]) > 32'(pending_q) + 1));
        service_clause_bad[r][6] = (32'(service_q[r]) > 32'(held_pending_q[r])
                + (32'(row_cmds_q[r]) + 32'(refreshes_q[r])) * STEP_BOUND + 32'(step_q[r]));
        service_clause_bad[r][7] = (32'(row_cmds_q[r]) + needed > 2 + 32'(preas_q[r]))
            || (preas_q[r] > refreshes_q[r])
            || ((preas_q[r] != '0) && ((refresh_state == REF_DRAIN)
                || (refresh_state == REF_PREA) || ((refresh_state == REF_REF) && prea_on_bus)));
        service_clause_bad[r][8] = (row_open_q[r]
            && (!bank_open || (bank_row != ledger_q[r][0].row)));
        service_clause_bad[r][9] = (row_closed_q[r] && bank_open);
        service_clause_bad[r][10] = (row_open_q[r] && row_closed_q[r]);
        service_clause_bad[r][11] = ((refreshes_q[r] != '0) && ((T_REFI_W + 3)'(u_refresh.refi_q)
                + (T_REFI_W + 3)'({service_q[r], 2'b00})
                + (T_REFI_W + 3)'(NUM_PHASE * (REFRESH_BOUND + 2))
                < (T_REFI_W + 3)'(cfg_timing.t_refi)));
        service_clause_bad[r][12] = (held_pending_q[r] > service_q[r])
            || ((held_pending_q[r] != '0) && (refreshes_q[r] == '0));
        service_bad[r] = (service_clause_bad[r] != '0);
      end
    end
  end

  // An access waits behind at most two others, each served within the service
  // bound, so the k-th oldest is at most (2 - k) bounds older than the service
  // count of the oldest.
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      queue_bad[r] = (count_q[r] != '0) && (service_q[r] == '0);
      for (int unsigned k = 0; k < LEDGER_DEPTH; k++) begin
        if (COUNT_W'(k) < count_q[r]) begin
          queue_bad[r] = queue_bad[r] || (32'(ledger_q[r][k].age)
              > 32'(service_q[r]) + (LEDGER_DEPTH - 1 - k) * SERVICE_BOUND);
        end
      end
    end
  end

  // A refresh that stays pending no longer than its bound ends long before the
  // next one falls due, so the clocks left to the next due and the pending count
  // add up to about tREFI and no refresh is queued behind another.
  logic due_bad;

  always_comb begin
    logic [T_REFI_W+2:0] reach;
    reach = (T_REFI_W + 3)'(u_refresh.refi_q) + (T_REFI_W + 3)'({pending_q, 2'b00});
    due_bad = (u_refresh.owed_q > 2'd1) || ((u_refresh.owed_q != '0)
        && ((refresh_state == REF_RUN) || (refresh_state == REF_RFC_WAIT)))
        || (sched_regs_ref_pending
        && (reach + (T_REFI_W + 3)'(NUM_PHASE - 1) < (T_REFI_W + 3)'(cfg_timing.t_refi)));
  end

  // port side: accesses stay in the partition
  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      acc_legal[r] = !port_sched_acc_valid[r] ||
          (sched_regs_init_done && bank_exists(port_sched_acc[r].bank) &&
           cfg_part[r][port_sched_acc[r].bank]);
    end
  end

  function automatic logic same_access(input ledger_entry_t entry, input bfy_access_t access);
    return (entry.write == access.write) && (entry.bank == access.bank)
        && (entry.row == access.row) && (entry.col == access.col)
        && (entry.buf_idx == access.buf_idx);
  endfunction

  function automatic logic is_fifo_cmd(input bfy_cmd_e cmd);
    return kind_of(cmd) != KIND_NONE;
  endfunction

  // Induction invariants. Each one ties the checker's record to the state the
  // scheduler keeps of the same thing, so that k-induction need not look back
  // to reset to exclude a state the scheduler cannot reach.
  logic [NUM_REQ_P-1:0] retire_prev_q;
  logic [NUM_REQ_P-1:0] inv_ledger_bad;
  // One bit per clause, so that a counterexample shows which clause failed.
  logic [NUM_REQ_P-1:0][9:0] ledger_clause_bad;
  logic [NUM_REQ_P-1:0][9:0] slot_clause_bad;
  logic [NUM_REQ_P-1:0] inv_slot_bad;
  logic inv_order_bad;
  logic inv_refresh_bad;
  logic [31:0] refresh_clause_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_prev_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        retire_prev_q[r] <= retire[r] && (count_q[r] != '0);
      end
    end
  end

  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_state
    // generator, its queue of waiting accesses and its slot in the arbiter
    logic cur_valid;
    bfy_access_t cur;
    logic [1:0] wait_count;
    logic wait_rd_ptr;
    logic wait_wr_ptr;
    bfy_access_t wait_first;
    bfy_access_t wait_second;
    logic ready;
    logic cmd_wait;
    logic slot_enter;
    bfy_slot_t slot;
    logic occupied;

    assign cur_valid = g_gen[r].u_cmd_gen.cur_valid_q;
    assign cur = g_gen[r].u_cmd_gen.cur_q;
    assign wait_count = g_gen[r].u_cmd_gen.u_wait_fifo.count_q;
    assign wait_rd_ptr = g_gen[r].u_cmd_gen.u_wait_fifo.rd_ptr_q;
    assign wait_wr_ptr = g_gen[r].u_cmd_gen.u_wait_fifo.wr_ptr_q;
    assign wait_first = g_gen[r].u_cmd_gen.u_wait_fifo.entry_q[wait_rd_ptr];
    assign wait_second = g_gen[r].u_cmd_gen.u_wait_fifo.entry_q[!wait_rd_ptr];
    assign ready = g_gen[r].u_cmd_gen.ready_q;
    assign cmd_wait = g_gen[r].u_cmd_gen.cmd_wait_q;
    assign slot_enter = g_gen[r].u_cmd_gen.slot_enter_q;
    assign slot = g_gen[r].u_cmd_gen.slot_q;
    assign occupied = u_arbiter.occupied_q[r];

    // ledger against the generator's accesses
    always_comb begin
      logic [9:0] bad;
      bad = '0;
      bad[0] = (count_q[r] != (COUNT_W'(cur_valid) + COUNT_W'(wait_count)));
      bad[1] = (wait_count > 2'd2) || ((wait_count != '0) && !cur_valid);
      bad[2] = ((wait_count == 2'd1) == (wait_rd_ptr == wait_wr_ptr));
      bad[3] = ((count_q[r] >= 2'd1) && !same_access(ledger_q[r][0], cur));
      bad[4] = ((count_q[r] >= 2'd2) && !same_access(ledger_q[r][1], wait_first));
      bad[5] = ((count_q[r] == 2'd3) && !same_access(ledger_q[r][2], wait_second));
      for (int unsigned k = 0; k < LEDGER_DEPTH; k++) begin
        if (COUNT_W'(k) < count_q[r]) begin
          bad[6] = bad[6] || !bank_exists(ledger_q[r][k].bank) || !cfg_part[r][ledger_q[r][k].bank]
              || (ledger_q[r][k].age == '0) || (ledger_q[r][k].age > AGE_LIMIT);
        end
        if (COUNT_W'(k + 1) < count_q[r]) begin
          bad[7] = bad[7] || (ledger_q[r][k].age < ledger_q[r][k+1].age);
        end
      end
      bad[8] = (ready && (retire_prev_q[r] ? (count_q[r] >= 2'd2) : (count_q[r] == LEDGER_FULL)));
      bad[9] = (!init_done_q && (count_q[r] != '0));
      ledger_clause_bad[r] = bad;
      inv_ledger_bad[r] = bad != '0;
    end

    // slot in the generator, the arbiter and the checker
    always_comb begin
      logic [9:0] bad;
      bad = '0;
      bad[0] = (occupied != (held_q[r] && !issued[r]));
      bad[1] = (cmd_wait != (slot_enter || held_q[r]));
      bad[2] = (slot_enter && held_q[r]);
      bad[3] = (held_q[r] && ((held_slot_q[r].cmd != slot.cmd)
          || (held_slot_q[r].bank != slot.bank) || (held_slot_q[r].row != slot.row)
          || (held_slot_q[r].col != slot.col) || (held_slot_q[r].buf_idx != slot.buf_idx)
          || (held_slot_q[r].enter_phase != slot.enter_phase)));
      bad[4] = (occupied && ((u_arbiter.body_q[r].cmd != slot.cmd)
          || (u_arbiter.body_q[r].bank != slot.bank) || (u_arbiter.body_q[r].row != slot.row)
          || (u_arbiter.body_q[r].col != slot.col)
          || (u_arbiter.body_q[r].buf_idx != slot.buf_idx)));
      bad[5] = (cmd_wait && (!cur_valid || !is_fifo_cmd(slot.cmd) || (slot.bank != cur.bank)
          || (slot.row != cur.row) || (slot.col != cur.col) || (slot.buf_idx != cur.buf_idx)));
      bad[6] = (cmd_wait && (kind_of(slot.cmd) == KIND_COL)
          && ((slot.cmd == CMD_WR) != cur.write));
      bad[7] = (!init_done_q && cmd_wait);
      bad[8] = (((refresh_state == REF_PREA) || (refresh_state == REF_REF)) && (cmd_wait
          || (cur_valid && !g_gen[r].u_cmd_gen.cur_window_q && g_gen[r].u_cmd_gen.cur_hit_d)));
      bad[9] = ((u_refresh.owed_q != '0) && cmd_wait && ((kind_of(slot.cmd) != KIND_COL)
          || g_gen[r].u_cmd_gen.cur_window_q));
      slot_clause_bad[r] = bad;
      inv_slot_bad[r] = bad != '0;
    end
  end

  // age matrix of the arbiter against the checker's
  always_comb begin
    inv_order_bad = 1'b0;
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      for (int unsigned j = 0; j < NUM_REQ_P; j++) begin
        if ((i != j) && u_arbiter.occupied_q[i] && u_arbiter.occupied_q[j]) begin
          inv_order_bad = inv_order_bad || (u_arbiter.older_q[i][j] != older_q[i][j])
              || (older_q[i][j] == older_q[j][i]);
        end
      end
    end
  end

  // Timer counts never exceed their gap. The vector checks only show that a
  // phase a timer allows is legal, so the progress proofs need this bound too.
  logic inv_timer_bad;
  logic [NUM_BANK_P-1:0] bank_range_bad;
  logic [NUM_BG_P-1:0] group_range_bad;

  for (genvar t = 0; t < NUM_BANK_P; t++) begin : g_bank_range
    assign bank_range_bad[t] =
        (32'(g_bank[t].u_bank_timer.wait_q.act_after_pre) > 32'(larger(gap_rp, gap_rfc)))
        || (32'(g_bank[t].u_bank_timer.wait_q.act_after_act) > 32'(gap_rc))
        || (32'(g_bank[t].u_bank_timer.wait_q.col_after_act) > 32'(gap_rcd))
        || (32'(g_bank[t].u_bank_timer.wait_q.pre_after_act) > 32'(gap_ras))
        || (32'(g_bank[t].u_bank_timer.wait_q.pre_after_rd) > 32'(gap_rtp))
        || (32'(g_bank[t].u_bank_timer.wait_q.pre_after_wr) > 32'(gap_wr_rec));
  end

  for (genvar g = 0; g < NUM_BG_P; g++) begin : g_group_range
    assign group_range_bad[g] = (32'(u_rank_timer.g_group[g].u_rrd_l.remain_q) > 32'(gap_rrd_l))
        || (32'(u_rank_timer.g_group[g].u_rrd_s.remain_q) > 32'(gap_rrd_s))
        || (32'(u_rank_timer.g_group[g].u_ccd_l.remain_q) > 32'(gap_ccd_l))
        || (32'(u_rank_timer.g_group[g].u_ccd_s.remain_q) > 32'(gap_ccd_s))
        || (32'(u_rank_timer.g_group[g].u_wtr_l.remain_q) > 32'(gap_wtr_l))
        || (32'(u_rank_timer.g_group[g].u_wtr_s.remain_q) > 32'(gap_wtr_s));
  end

  always_comb begin
    inv_timer_bad = (32'(u_rank_timer.u_rtw.remain_q) > 32'(gap_rtw));
    for (int unsigned k = 0; k < NUM_FAW; k++) begin
      inv_timer_bad = inv_timer_bad || (32'(u_rank_timer.faw_remain_q[k]) > 32'(gap_faw));
    end
    inv_timer_bad = inv_timer_bad || (bank_range_bad != '0) || (group_range_bad != '0);
  end

  // refresh engine against its own counters
  assign init_done_q = u_refresh.init_done_q;
  assign refresh_state = u_refresh.state_q;

  // longest step waits of the engine
  logic [T_LONG_W-1:0] wait_longest;
  logic [T_WAIT_W-1:0] power_longest;

  always_comb begin
    wait_longest = cfg_timing.t_xpr;
    wait_longest = (cfg_timing.t_zqinit > wait_longest) ? cfg_timing.t_zqinit : wait_longest;
    wait_longest = (cfg_timing.t_rfc > wait_longest) ? cfg_timing.t_rfc : wait_longest;
    wait_longest = (T_LONG_W'(cfg_timing.t_mod) > wait_longest) ? T_LONG_W'(cfg_timing.t_mod)
        : wait_longest;
    wait_longest = (T_LONG_W'(cfg_timing.t_mrd) > wait_longest) ? T_LONG_W'(cfg_timing.t_mrd)
        : wait_longest;
    wait_longest = (T_LONG_W'(cfg_timing.t_rp) > wait_longest) ? T_LONG_W'(cfg_timing.t_rp)
        : wait_longest;
    power_longest = (cfg_timing.t_reset_cyc > cfg_timing.t_cke_cyc) ? cfg_timing.t_reset_cyc
        : cfg_timing.t_cke_cyc;
  end

  always_comb begin
    logic running;
    logic [T_REFI_W:0] refi;
    logic [1:0] owed;
    running = (refresh_state >= REF_RUN) && (refresh_state <= REF_RFC_WAIT);
    refi = u_refresh.refi_q;
    owed = u_refresh.owed_q;
    refresh_clause_bad = '0;
    refresh_clause_bad[31] = regs_sched_init_start && (refresh_state != REF_IDLE);
    refresh_clause_bad[0] = (init_done_q != running);
    refresh_clause_bad[1] = (!init_done_q && (refresh_state > REF_ZQ_WAIT));
    refresh_clause_bad[2] = u_refresh.reseq_busy_q || u_refresh.replay_q;
    refresh_clause_bad[3] = (!init_done_q && ((owed != '0) || u_refresh.pending_q
        || u_refresh.due_fire_q));
    refresh_clause_bad[4] = (init_done_q && ((refi == '0)
        || (refi > (T_REFI_W + 1)'(cfg_timing.t_refi))));
    refresh_clause_bad[5] = (u_refresh.due_fire_q
        != (init_done_q && (refi <= (T_REFI_W + 1)'(NUM_PHASE))));
    refresh_clause_bad[6] = (owed == 2'd3);
    refresh_clause_bad[7] = (init_done_q && (u_refresh.pending_q
        != ((owed != '0) || (refresh_state == REF_RFC_WAIT))));
    refresh_clause_bad[8] = (((refresh_state == REF_DRAIN)
        || (refresh_state == REF_PREA) || (refresh_state == REF_REF)) && (owed == '0));
    refresh_clause_bad[9] = (running && (refresh_state != REF_RUN)
        && !u_refresh.prea_for_ref_q);
    refresh_clause_bad[10] = ((refresh_state == REF_RUN) && u_refresh.own_q);
    refresh_clause_bad[11] = (((refresh_state == REF_PREA)
        || (refresh_state == REF_REF)) && !u_refresh.own_q);
    refresh_clause_bad[21] = (refresh_state == REF_RFC_WAIT) && (owed != '0) && !u_refresh.own_q;
    refresh_clause_bad[12] = ((refresh_state == REF_RUN) && (u_refresh.wait_q != '0));
    refresh_clause_bad[13] = ((refresh_state == REF_REF)
        && (u_refresh.wait_q > T_LONG_W'(cfg_timing.t_rp)));
    refresh_clause_bad[14] = ((refresh_state == REF_RFC_WAIT)
        && (u_refresh.wait_q > cfg_timing.t_rfc));
    refresh_clause_bad[15] = ((refresh_state >= REF_MRS) && (u_refresh.power_q != '0));
    refresh_clause_bad[16] = (u_refresh.power_q > power_longest);
    refresh_clause_bad[17] = ((refresh_state < REF_MRS) && (u_refresh.dllk_q != '0));
    refresh_clause_bad[18] = (init_done_q && (u_refresh.dllk_q != '0));
    refresh_clause_bad[19] = (u_refresh.dllk_q > cfg_timing.t_dllk);
    refresh_clause_bad[20] = (u_refresh.wait_q > wait_longest);
    inv_refresh_bad = (refresh_clause_bad != '0);
  end

`ifdef FORMAL

  // environment of the scheduler
  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_env
    e_acc_owned :
    assume property (@(posedge clk) !checks_on || !port_sched_acc_valid[r] || acc_legal[r]);
  end

  // timing legality on DFI
  a_tim_window :
  assert property (@(posedge clk) !checks_on || window_fits);

  a_tim_act_bank :
  assert property (@(posedge clk) !checks_on || (act_bank_bad == '0));

  a_tim_act_rank :
  assert property (@(posedge clk) !checks_on || (act_rank_bad == '0));

  a_tim_col_bank :
  assert property (@(posedge clk) !checks_on || (col_bank_bad == '0));

  a_tim_col_rank :
  assert property (@(posedge clk) !checks_on || (col_rank_bad == '0));

  a_tim_pre :
  assert property (@(posedge clk) !checks_on || (pre_bad == '0));

  a_tim_prea :
  assert property (@(posedge clk) !checks_on || (prea_bad == '0));

  a_tim_ref :
  assert property (@(posedge clk) !checks_on || (ref_bad == '0));

  // timer vectors and placement
  a_vec_rank :
  assert property (@(posedge clk) !checks_on || (rank_vector_bad == '0));

  a_vec_place :
  assert property (@(posedge clk) !checks_on || ((place_bad == '0) && !place_twice));

  a_vec_bank :
  assert property (@(posedge clk) !checks_on || (bank_vector_bad == '0));

  a_vec_state :
  assert property (@(posedge clk) !checks_on || (bank_state_bad == '0));

  // exclusive ownership and ordering on DFI
  a_own_bank :
  assert property (@(posedge clk) !checks_on || (owner_bad == '0));

  a_ord_kind :
  assert property (@(posedge clk) !checks_on || (order_bad == '0));

  a_prg_refresh :
  assert property (@(posedge clk) !checks_on || (pending_q <= PEND_W'(REFRESH_BOUND)));

  a_prg_due :
  assert property (@(posedge clk) !checks_on || !due_bad);

  // induction invariants
  a_inv_order :
  assert property (@(posedge clk) !checks_on || !inv_order_bad);

  a_inv_refresh :
  assert property (@(posedge clk) !checks_on || !inv_refresh_bad);

  a_inv_timer :
  assert property (@(posedge clk) !checks_on || !inv_timer_bad);

  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_req
    // one slot per requestor
    a_own_one_slot :
    assert property (@(posedge clk) !checks_on || !enter[r] || !held_q[r]);

    a_own_from_slot :
    assert property (@(posedge clk) !checks_on || !issued[r] || (held_q[r] && slot_match[r]));

    a_own_single :
    assert property (@(posedge clk) !checks_on || !issued[r] || !issued_twice[r]);

    a_own_withdraw :
    assert property (@(posedge clk) !checks_on || !gen_arb_withdraw[r] || (held_q[r] && !issued[r]));

    a_own_enter :
    assert property (@(posedge clk) !checks_on || !enter[r] || enter_owned[r]);

    // entry clock and the wait in the FIFO
    a_ord_entry :
    assert property (@(posedge clk) !checks_on || !enter[r] || !slot_bank_bad[r]);

    a_ord_hold :
    assert property (@(posedge clk) !checks_on || !(held_q[r] && !issued[r] && !enter[r])
        || !slot_bank_bad[r]);

    a_ord_early :
    assert property (@(posedge clk) !checks_on || !(issued[r] && entered_prev_q[r])
        || (issued_phase[r] >= held_slot_q[r].enter_phase));

    a_ord_quiet :
    assert property (@(posedge clk) !checks_on || !held_q[r] || !quiet_bad[r]);

    // nothing lost or duplicated
    a_led_enter :
    assert property (@(posedge clk) !checks_on || !enter[r] || enter_matches_head[r]);

    a_led_column :
    assert property (@(posedge clk) !checks_on || !retire[r] || !column_bad[r]);

    a_led_row_cmd :
    assert property (@(posedge clk) !checks_on || !issued[r] || !row_cmd_bad[r]);

    a_led_capacity :
    assert property (@(posedge clk) !checks_on || !(accept[r] && (count_q[r] == LEDGER_FULL))
        || retire[r]);

    // bounded progress
    a_prg_fifo :
    assert property (@(posedge clk) !checks_on || (fifo_wait_q[r] <= WAIT_W'(FIFO_BOUND)));

    a_prg_enter :
    assert property (@(posedge clk) !checks_on || (idle_q[r] <= IDLE_W'(ENTER_BOUND)));

    a_prg_entry :
    assert property (@(posedge clk) !checks_on || (count_q[r] == '0)
        || (ledger_q[r][0].age <= AGE_BOUND));

    a_prg_service :
    assert property (@(posedge clk) !checks_on || (count_q[r] == '0)
        || (service_q[r] <= SERVICE_W'(SERVICE_BOUND)));

    a_prg_queue :
    assert property (@(posedge clk) !checks_on || !queue_bad[r]);

    a_prg_step :
    assert property (@(posedge clk) !checks_on || !service_bad[r]);

    a_inv_ledger :
    assert property (@(posedge clk) !checks_on || !inv_ledger_bad[r]);

    a_inv_slot :
    assert property (@(posedge clk) !checks_on || !inv_slot_bad[r]);
  end

`else

  // environment, checked against the testbench
  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_env
    e_acc_owned :
    assert property (@(posedge clk) disable iff (!checks_on)
        port_sched_acc_valid[r] |-> acc_legal[r]);
  end

  a_tim_window :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> window_fits);

  for (genvar p = 0; p < NUM_PHASE; p++) begin : g_phase
    a_tim_act_bank :
    assert property (@(posedge clk) disable iff (!checks_on)
        sched_issue[p].valid && (sched_issue[p].cmd == CMD_ACT) |-> !act_bank_bad[p]);

    a_tim_act_rank :
    assert property (@(posedge clk) disable iff (!checks_on)
        sched_issue[p].valid && (sched_issue[p].cmd == CMD_ACT) |-> !act_rank_bad[p]);

    a_tim_col_bank :
    assert property (@(posedge clk) disable iff (!checks_on) sched_issue[p].valid && (kind_of(
        sched_issue[p].cmd
    ) == KIND_COL) |-> !col_bank_bad[p]);

    a_tim_col_rank :
    assert property (@(posedge clk) disable iff (!checks_on) sched_issue[p].valid && (kind_of(
        sched_issue[p].cmd
    ) == KIND_COL) |-> !col_rank_bad[p]);

    a_tim_pre :
    assert property (@(posedge clk) disable iff (!checks_on)
        sched_issue[p].valid && (sched_issue[p].cmd == CMD_PRE) |-> !pre_bad[p]);

    a_tim_prea :
    assert property (@(posedge clk) disable iff (!checks_on)
        sched_issue[p].valid && (sched_issue[p].cmd == CMD_PREA) |-> !prea_bad[p]);

    a_tim_ref :
    assert property (@(posedge clk) disable iff (!checks_on)
        sched_issue[p].valid && (sched_issue[p].cmd == CMD_REF) |-> !ref_bad[p]);

    a_vec_place :
    assert property (@(posedge clk) disable iff (!checks_on)
        arb_rank_place[p].valid |-> !place_bad[p]);

    a_own_bank :
    assert property (@(posedge clk) disable iff (!checks_on) sched_issue[p].valid && (kind_of(
        sched_issue[p].cmd
    ) != KIND_NONE) |-> !owner_bad[p]);

    a_ord_kind :
    assert property (@(posedge clk) disable iff (!checks_on) sched_issue[p].valid && (kind_of(
        sched_issue[p].cmd
    ) != KIND_NONE) |-> !order_bad[p]);
  end

  a_own_bank_all :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> owner_bad == '0);

  a_prg_refresh :
  assert property (@(posedge clk) disable iff (!checks_on)
      sched_regs_ref_pending |-> pending_q <= PEND_W'(REFRESH_BOUND));

  a_prg_due :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !due_bad);

  a_vec_rank :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> rank_vector_bad == '0);

  a_vec_twice :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !place_twice);

  a_vec_bank :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> bank_vector_bad == '0);

  a_vec_state :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> bank_state_bad == '0);

  for (genvar r = 0; r < NUM_REQ_P; r++) begin : g_req
    a_own_one_slot :
    assert property (@(posedge clk) disable iff (!checks_on) enter[r] |-> !held_q[r]);

    a_own_from_slot :
    assert property (@(posedge clk) disable iff (!checks_on)
        issued[r] |-> held_q[r] && slot_match[r]);

    a_own_single :
    assert property (@(posedge clk) disable iff (!checks_on) issued[r] |-> !issued_twice[r]);

    a_own_withdraw :
    assert property (@(posedge clk) disable iff (!checks_on)
        gen_arb_withdraw[r] |-> held_q[r] && !issued[r]);

    a_own_enter :
    assert property (@(posedge clk) disable iff (!checks_on) enter[r] |-> enter_owned[r]);

    a_led_enter :
    assert property (@(posedge clk) disable iff (!checks_on) enter[r] |-> enter_matches_head[r]);

    a_ord_entry :
    assert property (@(posedge clk) disable iff (!checks_on) enter[r] |-> !slot_bank_bad[r]);

    a_ord_hold :
    assert property (@(posedge clk) disable iff (!checks_on)
        held_q[r] && !issued[r] && !enter[r] |-> !slot_bank_bad[r]);

    a_ord_early :
    assert property (@(posedge clk) disable iff (!checks_on)
        issued[r] && entered_prev_q[r] |-> issued_phase[r] >= held_slot_q[r].enter_phase);

    a_ord_quiet :
    assert property (@(posedge clk) disable iff (!checks_on) held_q[r] |-> !quiet_bad[r]);

    a_led_column :
    assert property (@(posedge clk) disable iff (!checks_on) retire[r] |-> !column_bad[r]);

    a_led_row_cmd :
    assert property (@(posedge clk) disable iff (!checks_on) issued[r] |-> !row_cmd_bad[r]);

    a_led_capacity :
    assert property (@(posedge clk) disable iff (!checks_on)
        accept[r] && (count_q[r] == LEDGER_FULL) |-> retire[r]);

    a_prg_fifo :
    assert property (@(posedge clk) disable iff (!checks_on)
        held_q[r] |-> fifo_wait_q[r] <= WAIT_W'(FIFO_BOUND));

    a_prg_enter :
    assert property (@(posedge clk) disable iff (!checks_on)
        count_q[r] != '0 |-> idle_q[r] <= IDLE_W'(ENTER_BOUND));

    a_prg_entry :
    assert property (@(posedge clk) disable iff (!checks_on)
        count_q[r] != '0 |-> ledger_q[r][0].age <= AGE_BOUND);

    a_prg_service :
    assert property (@(posedge clk) disable iff (!checks_on)
        count_q[r] != '0 |-> service_q[r] <= SERVICE_W'(SERVICE_BOUND));

    a_prg_queue :
    assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !queue_bad[r]);

    a_prg_step :
    assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !service_bad[r]);

    a_inv_ledger :
    assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !inv_ledger_bad[r]);

    a_inv_slot :
    assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !inv_slot_bad[r]);
  end

  a_inv_order :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !inv_order_bad);

  a_inv_refresh :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !inv_refresh_bad);

  a_inv_timer :
  assert property (@(posedge clk) disable iff (!checks_on) 1'b1 |-> !inv_timer_bad);

`endif

endmodule

bind bfy_sched bfy_sched_formal_sva #(
    .NUM_REQ_P     (NUM_REQ_P),
    .NUM_BG_P      (NUM_BG_P),
    .BANKS_PER_BG_P(BANKS_PER_BG_P),
    .ENTRY_BOUND   (bfy_formal_pkg::ENTRY_BOUND),
    .MARK_CYCLES   (bfy_formal_pkg::MARK_CYCLES),
    .FIFO_BOUND    (bfy_formal_pkg::FIFO_BOUND),
    .ENTER_BOUND   (bfy_formal_pkg::ENTER_BOUND),
    .REFRESH_BOUND (bfy_formal_pkg::REFRESH_BOUND),
    .SERVICE_BOUND (bfy_formal_pkg::SERVICE_BOUND),
    .STEP_BOUND    (bfy_formal_pkg::STEP_BOUND)
) u_bfy_sched_formal_sva (.*);
