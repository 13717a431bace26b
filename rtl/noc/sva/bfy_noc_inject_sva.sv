// Checker for bfy_noc_inject

module bfy_noc_inject_sva
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NODE_P  = 0,
    parameter  int unsigned NX_P    = NOC_NX,
    parameter  int unsigned NY_P    = NOC_NY,
    parameter  int unsigned CONN_P  = 4,
    parameter  int unsigned SUBS_P  = 3,
    parameter  int unsigned RSUBS_P = 2,
    localparam int unsigned PTR_W   = (SUBS_P > 1) ? $clog2(SUBS_P) : 1
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input bfy_noc_table_t                                                     regs_inj_table,
    input logic             [NOC_PERIOD_W-1:0]                                regs_inj_period,
    input logic                                                               regs_inj_start,
    input logic             [  NOC_SLOT_W-1:0]                                inj_regs_slot,
    input logic             [      CONN_P-1:0][ SUBS_P-1:0]                   ni_inj_head_valid,
    input bfy_noc_payload_t [      CONN_P-1:0][ SUBS_P-1:0]                   ni_inj_head_payload,
    input logic             [      CONN_P-1:0][ SUBS_P-1:0]                   inj_ni_head_pop,
    input logic             [      CONN_P-1:0][RSUBS_P-1:0]                   ni_inj_free,
    input logic                                                               ej_inj_credit_valid,
    input logic             [  NOC_PEER_W-1:0]                                ej_inj_credit_peer,
    input bfy_noc_credits_t                                                   ej_inj_credits,
    input bfy_noc_flit_t                                                      inj_router_flit,
    input logic                                                               regs_inj_mon_en,
    input bfy_noc_lat_t                                                       inj_regs_lat,
    input logic             [      CONN_P-1:0][        1:0]                   inj_regs_viol_inc,
    input logic                                                               inj_regs_idle,
    input logic             [      CONN_P-1:0][ SUBS_P-1:0][NOC_CREDIT_W-1:0] credit_q,
    input logic             [      CONN_P-1:0][RSUBS_P-1:0][NOC_CREDIT_W-1:0] owed_q,
    input logic             [      CONN_P-1:0][  PTR_W-1:0]                   rr_q
);

  localparam logic IS_MEM = node_is_mem(NODE_P, NX_P, NY_P);
  localparam int unsigned SUM_W = NOC_CREDIT_W + 1;
  localparam logic [SUM_W-1:0] DEPTH = SUM_W'(NOC_DST_DEPTH);

  typedef logic [CONN_P-1:0][NOC_NODE_W-1:0] conn_node_t;
  typedef logic [CONN_P-1:0][NOC_LAT_W-1:0] conn_lat_t;
  typedef logic [CONN_P-1:0][SUBS_P-1:0][NOC_CREDIT_W-1:0] credit_t;

  function automatic int unsigned peer_node(input int unsigned peer);
    return IS_MEM ? req_node(peer, NX_P, NY_P) : mem_node(peer, NX_P, NY_P);
  endfunction

  // destination node and path delay by connection
  function automatic conn_node_t node_of_conn();
    conn_node_t node;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      node[c] = NOC_NODE_W'(peer_node(c));
    end
    return node;
  endfunction

  function automatic credit_t full_credits();
    credit_t credit;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      for (int unsigned s = 0; s < SUBS_P; s++) begin
        credit[c][s] = NOC_CREDIT_W'(NOC_DST_DEPTH);
      end
    end
    return credit;
  endfunction

  function automatic logic peer_exists(input logic [NOC_PEER_W-1:0] peer);
    return int'(peer) < int'(CONN_P);
  endfunction

  function automatic conn_lat_t delay_of_conn();
    conn_lat_t delay;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      delay[c] = NOC_LAT_W'(path_delay(NODE_P, peer_node(c), NX_P));
    end
    return delay;
  endfunction

  localparam conn_node_t CONN_NODE = node_of_conn();
  localparam credit_t FULL = full_credits();
  localparam conn_lat_t CONN_DELAY = delay_of_conn();

  function automatic logic [NOC_SLOT_W-1:0] slot_after(input logic [NOC_SLOT_W-1:0] slot,
                                                       input logic [NOC_PERIOD_W-1:0] period);
    return (NOC_PERIOD_W'(slot) + 1'b1 >= period) ? '0 : slot + 1'b1;
  endfunction

  function automatic bfy_noc_kind_e sub_kind(input int unsigned sub);
    if (IS_MEM) begin
      return (sub == SUB_R) ? KIND_R : KIND_B;
    end
    if (sub == SUB_AR) begin
      return KIND_AR;
    end
    return (sub == SUB_AW) ? KIND_AW : KIND_W;
  endfunction

  function automatic logic kind_sent(input bfy_noc_kind_e kind);
    if (IS_MEM) begin
      return (kind == KIND_R) || (kind == KIND_B);
    end
    return (kind == KIND_AR) || (kind == KIND_AW) || (kind == KIND_W);
  endfunction

  // Simulation starts from random state, and the first edge can come before
  // the reset, so checks wait for the reset. Only this flag has an initial
  // value.
  /* verilator lint_off PROCASSINIT */
  logic                                        armed_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                                        live_q;
  logic                                        past_start_q;
  bfy_noc_entry_t                              decided_entry;
  bfy_noc_entry_t                              sent_entry;
  logic           [    CONN_P-1:0]             decided_conn;
  logic           [NOC_NODE_W-1:0]             flit_dst;
  logic                                        flit_conn_ok;
  logic           [    CONN_P-1:0][SUBS_P-1:0] credit_over;
  logic           [    CONN_P-1:0][SUBS_P-1:0] eligible;
  logic           [    CONN_P-1:0]             eligible_any;
  logic           [    CONN_P-1:0]             conn_due;
  logic                                        send_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  // mark the cycles after the first one out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= 1'b0;
      past_start_q <= 1'b0;
    end else begin
      live_q       <= 1'b1;
      past_start_q <= regs_inj_start;
    end
  end

  // read the table entries of the decision and of the sending slot
  assign decided_entry = regs_inj_table[slot_after(inj_regs_slot, regs_inj_period)];
  assign sent_entry = regs_inj_table[inj_regs_slot];
  assign flit_dst = NOC_NODE_W'(node_index(
      32'(inj_router_flit.dst_x), 32'(inj_router_flit.dst_y), NX_P
  ));

  for (genvar c = 0; c < CONN_P; c++) begin : g_decided
    localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(c);

    assign decided_conn[c] = decided_entry.valid && (decided_entry.peer == PEER);
  end

  always_comb begin
    flit_conn_ok = 1'b0;
    if (sent_entry.valid && peer_exists(sent_entry.peer)) begin
      flit_conn_ok = (CONN_NODE[sent_entry.peer] == flit_dst);
    end
  end

  // credits after this cycle's sends and returns
  for (genvar c = 0; c < CONN_P; c++) begin : g_sum
    localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(c);

    for (genvar s = 0; s < SUBS_P; s++) begin : g_sub
      logic [SUM_W-1:0] back;

      assign back = (ej_inj_credit_valid && (ej_inj_credit_peer == PEER)) ?
          SUM_W'(ej_inj_credits[s]) : '0;
      assign credit_over[c][s] = (SUM_W'(credit_q[c][s]) + back) > DEPTH;
    end
  end

  for (genvar c = 0; c < CONN_P; c++) begin : g_eligible
    for (genvar s = 0; s < SUBS_P; s++) begin : g_sub
      assign eligible[c][s] = ni_inj_head_valid[c][s] && (credit_q[c][s] != '0);
    end
    assign eligible_any[c] = (eligible[c] != '0);
    assign conn_due[c] = decided_conn[c] && (eligible_any[c] || (owed_q[c] != '0));
  end

  assign send_due = (conn_due != '0);

  // counters stay within the buffer depth
  for (genvar c = 0; c < CONN_P; c++) begin : g_conn
    for (genvar s = 0; s < SUBS_P; s++) begin : g_sub
      a_credit_range :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          SUM_W'(credit_q[c][s]) <= DEPTH);

      a_credit_return :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q) !credit_over[c][s]);

      // a pop takes an eligible head in a slot of its connection
      a_pop_eligible :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          inj_ni_head_pop[c][s] |-> ni_inj_head_valid[c][s] && (credit_q[c][s] != '0));

      a_pop_slot :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          inj_ni_head_pop[c][s] |-> decided_conn[c]);

      // the popped head leaves in the next cycle
      a_pop_flit :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          inj_ni_head_pop[c][s] |=> inj_router_flit.valid && (inj_router_flit.payload == $past(
          ni_inj_head_payload[c][s]
      )) && (flit_dst == CONN_NODE[c]) && (inj_router_flit.kind == sub_kind(
          s
      )));
    end

    for (genvar r = 0; r < RSUBS_P; r++) begin : g_rsub
      a_owed_range :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          SUM_W'(owed_q[c][r]) <= DEPTH);
    end

    // A one-bit pointer or a two-bit count of three sub-queues cannot leave its range.
    if (SUBS_P < (1 << PTR_W)) begin : g_rr_range
      a_rr_range :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          int'(rr_q[c]) < int'(SUBS_P));
    end

    if (SUBS_P < NOC_MAX_SUBS) begin : g_viol_range
      a_viol_range :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          int'(inj_regs_viol_inc[c]) <= int'(SUBS_P));
    end

    // violations only while the monitor is on
    a_viol_enabled :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        live_q && (inj_regs_viol_inc[c] != '0) |-> $past(
        regs_inj_mon_en
    ));

    // the round robin moves past the winner
    for (genvar s = 0; s < SUBS_P; s++) begin : g_rr_step
      a_rr_step :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          inj_ni_head_pop[c][s] |=> int'(rr_q[c]) == ((s + 1) % int'(SUBS_P)));
    end

    // a freed entry is owed from the next cycle
    for (genvar r = 0; r < RSUBS_P; r++) begin : g_free
      a_free_owed :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          ni_inj_free[c][r] |=> owed_q[c][r] != '0);
    end

    // a slot of the connection sends a head if one is eligible, else owed credits
    a_slot_pop :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        decided_conn[c] && eligible_any[c] |-> inj_ni_head_pop[c] != '0);

    a_slot_credit_only :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        decided_conn[c] && !eligible_any[c] && (owed_q[c] != '0) |=>
        inj_router_flit.valid && (inj_router_flit.kind == KIND_CREDIT));

    // every flit of the connection carries what was owed
    for (genvar r = 0; r < RSUBS_P; r++) begin : g_carry
      a_carry_owed :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          decided_conn[c] && (eligible_any[c] || (owed_q[c] != '0)) |=>
          inj_router_flit.credits[r] == $past(
          owed_q[c][r]
      ));
    end
  end

  // nothing leaves without a slot that has something to send
  a_flit_due :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !send_due |=> !inj_router_flit.valid);

  // at most one head leaves per cycle
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q) $onehot0(inj_ni_head_pop));

  // a flit only in a slot of its connection
  a_flit_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      live_q && !past_start_q && inj_router_flit.valid |-> flit_conn_ok);

  // slot counter steps modulo the period
  a_slot_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      live_q |-> inj_regs_slot == ($past(
      regs_inj_start
  ) ? '0 : slot_after(
      $past(inj_regs_slot), $past(regs_inj_period)
  )));

  // header of every sent flit
  a_flit_source :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_router_flit.valid |-> inj_router_flit.src == NOC_NODE_W'(NODE_P));

  a_flit_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_router_flit.valid |-> (inj_router_flit.kind == KIND_CREDIT) || kind_sent(
      inj_router_flit.kind
  ));

  a_flit_credit_only :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_router_flit.valid && (inj_router_flit.kind == KIND_CREDIT) |->
      (inj_router_flit.credits != '0) && (inj_router_flit.payload == '0));

  for (genvar r = 0; r < NOC_MAX_SUBS; r++) begin : g_carried
    if (r < RSUBS_P) begin : g_used
      a_carried_range :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          SUM_W'(inj_router_flit.credits[r]) <= DEPTH);
    end else begin : g_unused
      a_carried_unused :
      assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
          inj_router_flit.credits[r] == '0);
    end
  end

  a_empty_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      !inj_router_flit.valid |-> inj_router_flit == '0);

  // a latency comes with its payload flit and covers the path
  a_lat_flit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_regs_lat.lat_valid |-> inj_router_flit.valid && (inj_router_flit.kind != KIND_CREDIT));

  a_lat_peer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_regs_lat.lat_valid |-> peer_exists(
      inj_regs_lat.lat_peer
  ) && (CONN_NODE[inj_regs_lat.lat_peer] == flit_dst));

  a_lat_floor :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_regs_lat.lat_valid && peer_exists(
      inj_regs_lat.lat_peer
  ) |-> inj_regs_lat.latency > CONN_DELAY[inj_regs_lat.lat_peer]);

  // idle only with every credit home
  a_idle_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      inj_regs_idle |-> (credit_q == FULL) && (owed_q == '0));

  // returned credits of sub-channels this NI does not send are zero
  for (genvar s = SUBS_P; s < NOC_MAX_SUBS; s++) begin : g_unused_back
    a_back_unused :
    assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
        ej_inj_credit_valid |-> ej_inj_credits[s] == '0);
  end

endmodule

bind bfy_noc_inject bfy_noc_inject_sva #(
    .NODE_P (NODE_P),
    .NX_P   (NX_P),
    .NY_P   (NY_P),
    .CONN_P (CONN_P),
    .SUBS_P (SUBS_P),
    .RSUBS_P(RSUBS_P)
) u_bfy_noc_inject_sva (.*);
