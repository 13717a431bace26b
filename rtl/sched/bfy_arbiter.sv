// Global FIFO arbiter

module bfy_arbiter
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_REQ_P = NUM_REQ,
    parameter int unsigned NUM_BG_P  = NUM_BG
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  bfy_slot_t  [NUM_REQ_P-1:0]                 gen_arb_slot,
    input  logic       [NUM_REQ_P-1:0]                 gen_arb_withdraw,
    output logic       [NUM_REQ_P-1:0]                 arb_gen_busy,
    input  logic                                       ref_arb_own,
    input  bfy_maint_t                                 ref_arb_maint,
    input  logic       [ NUM_BG_P-1:0][ NUM_PHASE-1:0] rank_arb_act_ok,
    input  logic       [ NUM_BG_P-1:0][ NUM_PHASE-1:0] rank_arb_rd_ok,
    input  logic       [ NUM_BG_P-1:0][ NUM_PHASE-1:0] rank_arb_wr_ok,
    output bfy_issue_t [NUM_PHASE-1:0]                 arb_rank_place,
    output bfy_issue_t [NUM_PHASE-1:0]                 sched_issue,
    output logic       [NUM_PHASE-1:0][DFI_ADDR_W-1:0] dfi_address,
    output logic       [NUM_PHASE-1:0][      BA_W-1:0] dfi_bank,
    output logic       [NUM_PHASE-1:0][      BG_W-1:0] dfi_bg,
    output logic       [NUM_PHASE-1:0]                 dfi_act_n,
    output logic       [NUM_PHASE-1:0]                 dfi_cs_n
);

  // DDR4 address pins with a command meaning
  localparam int unsigned ADDR_RAS_N = 16;
  localparam int unsigned ADDR_CAS_N = 15;
  localparam int unsigned ADDR_WE_N = 14;
  localparam int unsigned ADDR_BURST_CHOP_N = 12;
  localparam int unsigned ADDR_AUTO_PRE = 10;
  localparam int unsigned ADDR_COL_LOW = 3;

  typedef struct packed {
    bfy_cmd_e               cmd;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_BURST_W-1:0] col;
    logic [BUF_IDX_W-1:0]   buf_idx;
  } slot_body_t;

  typedef struct packed {
    logic [NUM_PHASE-1:0] act;
    logic [NUM_PHASE-1:0] rdwr;
    logic [NUM_PHASE-1:0] pre;
  } phase_take_t;

  typedef struct packed {
    logic [NUM_PHASE-1:0][DFI_ADDR_W-1:0] address;
    logic [NUM_PHASE-1:0][BA_W-1:0]       bank;
    logic [NUM_PHASE-1:0][BG_W-1:0]       bg;
    logic [NUM_PHASE-1:0]                 act_n;
    logic [NUM_PHASE-1:0]                 cs_n;
  } dfi_cmd_t;

  // slot state
  logic [NUM_REQ_P-1:0] occupied_q;
  logic [NUM_REQ_P-1:0] occupied_d;
  logic [NUM_REQ_P-1:0] occupied_en;
  slot_body_t [NUM_REQ_P-1:0] body_q;
  logic [NUM_REQ_P-1:0][NUM_REQ_P-1:0] older_q;

  // this cycle's view of the slots
  logic [NUM_REQ_P-1:0] slot_live;
  slot_body_t [NUM_REQ_P-1:0] slot_body;
  logic [NUM_REQ_P-1:0][NUM_REQ_P-1:0] slot_older;
  logic [NUM_REQ_P-1:0][NUM_PHASE-1:0] slot_legal;
  logic [NUM_REQ_P-1:0] slot_act;
  logic [NUM_REQ_P-1:0] slot_rdwr;
  logic [NUM_REQ_P-1:0] slot_pre;
  logic [NUM_REQ_P-1:0] slot_leave;

  // candidates
  logic fifo_open;
  logic [NUM_REQ_P-1:0] cand_act;
  logic [NUM_REQ_P-1:0] cand_rdwr;
  logic [NUM_REQ_P-1:0] cand_pre;
  logic [NUM_REQ_P-1:0] older_than_act;
  logic [NUM_REQ_P-1:0] older_than_rdwr;
  logic act_before_rdwr;
  logic pre_before_act;
  logic pre_before_rdwr;
  logic [NUM_PHASE-1:0] act_legal;
  logic [NUM_PHASE-1:0] rdwr_legal;
  logic [NUM_PHASE-1:0] pre_legal;
  bfy_issue_t act_issue;
  bfy_issue_t rdwr_issue;
  bfy_issue_t pre_issue;
  bfy_issue_t maint_issue;
  phase_take_t take;
  logic placed_act;
  logic placed_rdwr;
  logic placed_pre;

  // outputs
  bfy_issue_t [NUM_PHASE-1:0] issue_q;
  dfi_cmd_t dfi_cmd_d;
  dfi_cmd_t dfi_cmd_q;

  function automatic logic [NUM_PHASE-1:0] lowest_phase(input logic [NUM_PHASE-1:0] legal);
    logic [NUM_PHASE-1:0] pick;
    logic [NUM_PHASE-1:0] below;
    below = '0;
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      pick[q]  = legal[q] && (below == '0);
      below[q] = legal[q];
    end
    return pick;
  endfunction

  // Placement table. Orders the three candidates by age and gives each its
  // earliest legal phase not taken by an older one. The two cyclic age
  // codes cannot occur and share the default order.
  function automatic phase_take_t place_table(
      input logic [NUM_PHASE-1:0] act_vec, input logic [NUM_PHASE-1:0] rdwr_vec,
      input logic [NUM_PHASE-1:0] pre_vec, input logic act_first_rdwr, input logic pre_first_act,
      input logic pre_first_rdwr);
    phase_take_t result;
    case ({
      act_first_rdwr, pre_first_act, pre_first_rdwr
    })
      3'b100: begin
        result.act  = lowest_phase(act_vec);
        result.rdwr = lowest_phase(rdwr_vec & ~result.act);
        result.pre  = lowest_phase(pre_vec & ~result.act & ~result.rdwr);
      end
      3'b101: begin
        result.act  = lowest_phase(act_vec);
        result.pre  = lowest_phase(pre_vec & ~result.act);
        result.rdwr = lowest_phase(rdwr_vec & ~result.act & ~result.pre);
      end
      3'b111: begin
        result.pre  = lowest_phase(pre_vec);
        result.act  = lowest_phase(act_vec & ~result.pre);
        result.rdwr = lowest_phase(rdwr_vec & ~result.pre & ~result.act);
      end
      3'b010: begin
        result.rdwr = lowest_phase(rdwr_vec);
        result.pre  = lowest_phase(pre_vec & ~result.rdwr);
        result.act  = lowest_phase(act_vec & ~result.rdwr & ~result.pre);
      end
      3'b011: begin
        result.pre  = lowest_phase(pre_vec);
        result.rdwr = lowest_phase(rdwr_vec & ~result.pre);
        result.act  = lowest_phase(act_vec & ~result.pre & ~result.rdwr);
      end
      default: begin
        result.rdwr = lowest_phase(rdwr_vec);
        result.act  = lowest_phase(act_vec & ~result.rdwr);
        result.pre  = lowest_phase(pre_vec & ~result.rdwr & ~result.act);
      end
    endcase
    return result;
  endfunction

  function automatic dfi_cmd_t dfi_encode(input bfy_issue_t [NUM_PHASE-1:0] issue);
    dfi_cmd_t pins;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      pins.address[p] = '0;
      pins.bank[p] = '0;
      pins.bg[p] = '0;
      pins.act_n[p] = 1'b1;
      pins.cs_n[p] = !issue[p].valid;
      if (issue[p].valid) begin
        pins.bank[p] = issue[p].bank[BA_W-1:0];
        pins.bg[p]   = issue[p].bank[BANK_W-1:BA_W];
        case (issue[p].cmd)
          CMD_ACT: begin
            pins.act_n[p] = 1'b0;
            pins.address[p][ROW_W-1:0] = issue[p].row;
          end
          CMD_RD: begin
            pins.address[p][ADDR_RAS_N] = 1'b1;
            pins.address[p][ADDR_WE_N] = 1'b1;
            pins.address[p][ADDR_BURST_CHOP_N] = 1'b1;
            pins.address[p][ADDR_COL_LOW+:COL_BURST_W] = issue[p].col;
          end
          CMD_WR: begin
            pins.address[p][ADDR_RAS_N] = 1'b1;
            pins.address[p][ADDR_BURST_CHOP_N] = 1'b1;
            pins.address[p][ADDR_COL_LOW+:COL_BURST_W] = issue[p].col;
          end
          CMD_PRE: begin
            pins.address[p][ADDR_CAS_N] = 1'b1;
          end
          CMD_PREA: begin
            pins.address[p][ADDR_CAS_N] = 1'b1;
            pins.address[p][ADDR_AUTO_PRE] = 1'b1;
          end
          CMD_REF: begin
            pins.address[p][ADDR_WE_N] = 1'b1;
          end
          CMD_MRS: begin
            pins.address[p][MR_W-1:0] = issue[p].mr_value;
          end
          CMD_ZQCL: begin
            pins.address[p][ADDR_RAS_N] = 1'b1;
            pins.address[p][ADDR_CAS_N] = 1'b1;
            pins.address[p][ADDR_AUTO_PRE] = 1'b1;
          end
          CMD_NOP: begin
            pins.cs_n[p] = 1'b1;
          end
          default: begin
            pins.cs_n[p] = 1'b1;
          end
        endcase
      end
    end
    return pins;
  endfunction

  // present entering slots alongside held ones
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      slot_live[i] = (occupied_q[i] || gen_arb_slot[i].enter) && !gen_arb_withdraw[i];
      if (gen_arb_slot[i].enter) begin
        slot_body[i] = '{
            cmd: gen_arb_slot[i].cmd,
            bank: gen_arb_slot[i].bank,
            row: gen_arb_slot[i].row,
            col: gen_arb_slot[i].col,
            buf_idx: gen_arb_slot[i].buf_idx
        };
      end else begin
        slot_body[i] = body_q[i];
      end
      slot_act[i] = slot_live[i] && (slot_body[i].cmd == CMD_ACT);
      slot_rdwr[i] = slot_live[i] && ((slot_body[i].cmd == CMD_RD) || (slot_body[i].cmd == CMD_WR));
      slot_pre[i] = slot_live[i] && (slot_body[i].cmd == CMD_PRE);
    end
  end

  // Age matrix, row i marks the slots older than slot i. An entering slot is
  // younger than every held one, and same-cycle entries order by phase, then
  // requestor. Rows of departed slots go stale and are masked by liveness.
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      for (int unsigned j = 0; j < NUM_REQ_P; j++) begin
        if (i == j) begin
          slot_older[i][j] = 1'b0;
        end else if (gen_arb_slot[i].enter) begin
          slot_older[i][j] = occupied_q[j] || (gen_arb_slot[j].enter &&
              ((gen_arb_slot[j].enter_phase < gen_arb_slot[i].enter_phase) ||
               ((gen_arb_slot[j].enter_phase == gen_arb_slot[i].enter_phase) && (j < i))));
        end else begin
          slot_older[i][j] = older_q[i][j] && !gen_arb_slot[j].enter;
        end
      end
    end
  end

  // mask each slot's legal phases by its rank vector and entry phase
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      logic [NUM_PHASE-1:0] rank_ok;
      logic [NUM_PHASE-1:0] entry_ok;
      rank_ok = '0;
      for (int unsigned g = 0; g < NUM_BG_P; g++) begin
        if (slot_body[i].bank[BANK_W-1:BA_W] == BG_W'(g)) begin
          if (slot_body[i].cmd == CMD_ACT) begin
            rank_ok = rank_arb_act_ok[g];
          end else if (slot_body[i].cmd == CMD_RD) begin
            rank_ok = rank_arb_rd_ok[g];
          end else if (slot_body[i].cmd == CMD_WR) begin
            rank_ok = rank_arb_wr_ok[g];
          end
        end
      end
      if (slot_body[i].cmd == CMD_PRE) begin
        rank_ok = '1;
      end
      for (int unsigned q = 0; q < NUM_PHASE; q++) begin
        entry_ok[q] = !gen_arb_slot[i].enter || (PHASE_W'(q) >= gen_arb_slot[i].enter_phase);
      end
      slot_legal[i] = rank_ok & entry_ok;
    end
  end

  // pick the oldest of each kind by an N x N reduce over the age matrix
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      cand_act[i]  = slot_act[i] && ((slot_older[i] & slot_act) == '0);
      cand_rdwr[i] = slot_rdwr[i] && ((slot_older[i] & slot_rdwr) == '0);
      cand_pre[i]  = slot_pre[i] && ((slot_older[i] & slot_pre) == '0);
    end
  end

  // compare candidate ages, a missing one counts as youngest
  always_comb begin
    older_than_act  = (cand_act == '0) ? '1 : '0;
    older_than_rdwr = (cand_rdwr == '0) ? '1 : '0;
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      if (cand_act[i]) begin
        older_than_act = older_than_act | slot_older[i];
      end
      if (cand_rdwr[i]) begin
        older_than_rdwr = older_than_rdwr | slot_older[i];
      end
    end
    act_before_rdwr = (older_than_rdwr & cand_act) != '0;
    pre_before_act  = (older_than_act & cand_pre) != '0;
    pre_before_rdwr = (older_than_rdwr & cand_pre) != '0;
  end

  // Maintenance takes the whole cycle. The refresh engine sends it only
  // while it owns the bus, so this gate costs nothing and keeps a stray
  // maintenance command from sharing a cycle with FIFO commands.
  assign fifo_open = !ref_arb_own && !ref_arb_maint.valid;

  // gather each candidate's vector and command
  always_comb begin
    act_legal  = '0;
    rdwr_legal = '0;
    pre_legal  = '0;
    act_issue  = '0;
    rdwr_issue = '0;
    pre_issue  = '0;
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      bfy_issue_t slot_issue;
      slot_issue = '{
          valid: 1'b1,
          cmd: slot_body[i].cmd,
          req: REQ_W'(i),
          bank: slot_body[i].bank,
          row: slot_body[i].row,
          col: slot_body[i].col,
          buf_idx: slot_body[i].buf_idx,
          mr_value: '0
      };
      if (cand_act[i]) begin
        act_legal = act_legal | slot_legal[i];
        act_issue = act_issue | slot_issue;
      end
      if (cand_rdwr[i]) begin
        rdwr_legal = rdwr_legal | slot_legal[i];
        rdwr_issue = rdwr_issue | slot_issue;
      end
      if (cand_pre[i]) begin
        pre_legal = pre_legal | slot_legal[i];
        pre_issue = pre_issue | slot_issue;
      end
    end
    if (!fifo_open) begin
      act_legal  = '0;
      rdwr_legal = '0;
      pre_legal  = '0;
    end
  end

  assign take = place_table(
      act_legal, rdwr_legal, pre_legal, act_before_rdwr, pre_before_act, pre_before_rdwr
  );
  assign placed_act = take.act != '0;
  assign placed_rdwr = take.rdwr != '0;
  assign placed_pre = take.pre != '0;

  assign maint_issue = '{
          valid: 1'b1,
          cmd: ref_arb_maint.cmd,
          req: '0,
          bank: ref_arb_maint.bank,
          row: '0,
          col: '0,
          buf_idx: '0,
          mr_value: ref_arb_maint.mr_value
      };

  // Drive each phase from the command that took it. The takers are
  // exclusive (maintenance closes the FIFO), so a flat AND-OR replaces a
  // priority chain on the loop into the rank timer.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      arb_rank_place[p] = '0;
      if (ref_arb_maint.valid && (ref_arb_maint.phase == PHASE_W'(p))) begin
        arb_rank_place[p] = arb_rank_place[p] | maint_issue;
      end
      if (take.act[p]) begin
        arb_rank_place[p] = arb_rank_place[p] | act_issue;
      end
      if (take.rdwr[p]) begin
        arb_rank_place[p] = arb_rank_place[p] | rdwr_issue;
      end
      if (take.pre[p]) begin
        arb_rank_place[p] = arb_rank_place[p] | pre_issue;
      end
    end
  end

  // free placed and withdrawn slots, capture entering ones
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
      slot_leave[i] = gen_arb_withdraw[i] || (cand_act[i] && placed_act) ||
          (cand_rdwr[i] && placed_rdwr) || (cand_pre[i] && placed_pre);
      occupied_d[i] = (occupied_q[i] || gen_arb_slot[i].enter) && !slot_leave[i];
      occupied_en[i] = gen_arb_slot[i].enter || slot_leave[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      body_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
        if (occupied_en[i]) begin
          occupied_q[i] <= occupied_d[i];
        end
        if (gen_arb_slot[i].enter) begin
          body_q[i] <= slot_body[i];
        end
      end
    end
  end

  // register the age matrix where a slot enters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_REQ_P; i++) begin
        for (int unsigned j = 0; j < NUM_REQ_P; j++) begin
          if (gen_arb_slot[i].enter || gen_arb_slot[j].enter) begin
            older_q[i][j] <= slot_older[i][j];
          end
        end
      end
    end
  end

  // register the issue bus and the DFI command pins together
  assign dfi_cmd_d = dfi_encode(arb_rank_place);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q   <= '0;
      dfi_cmd_q <= '{address: '0, bank: '0, bg: '0, act_n: '1, cs_n: '1};
    end else begin
      issue_q   <= arb_rank_place;
      dfi_cmd_q <= dfi_cmd_d;
    end
  end

  assign arb_gen_busy = occupied_q;
  assign sched_issue = issue_q;
  assign dfi_address = dfi_cmd_q.address;
  assign dfi_bank = dfi_cmd_q.bank;
  assign dfi_bg = dfi_cmd_q.bg;
  assign dfi_act_n = dfi_cmd_q.act_n;
  assign dfi_cs_n = dfi_cmd_q.cs_n;

endmodule
