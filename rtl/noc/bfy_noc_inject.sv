// NoC inject unit

module bfy_noc_inject
  import bfy_noc_pkg::*;
#(
    parameter int unsigned NODE_P  = 0,
    parameter int unsigned NX_P    = NOC_NX,
    parameter int unsigned NY_P    = NOC_NY,
    // connections of this NI: channels at a requestor NI, requestors at a memory NI
    parameter int unsigned CONN_P  = 4,
    // sub-queues it sends: 3 (AR, AW, W) or 2 (R, B)
    parameter int unsigned SUBS_P  = 3,
    // sub-channels it receives: 2 (R, B) or 3 (AR, AW, W)
    parameter int unsigned RSUBS_P = 2
) (
    input logic clk,
    input logic rst_n,

    // schedule
    input  bfy_noc_table_t                    regs_inj_table,
    input  logic           [NOC_PERIOD_W-1:0] regs_inj_period,
    // restart pulse, already through the start stages: slot counter reads 0 in the next cycle
    input  logic                              regs_inj_start,
    output logic           [  NOC_SLOT_W-1:0] inj_regs_slot,

    // source queue heads, indexed [connection][sub-queue]
    input  logic             [CONN_P-1:0][SUBS_P-1:0] ni_inj_head_valid,
    input  bfy_noc_payload_t [CONN_P-1:0][SUBS_P-1:0] ni_inj_head_payload,
    output logic             [CONN_P-1:0][SUBS_P-1:0] inj_ni_head_pop,

    // destination buffer entries freed this cycle, indexed [connection][received sub-channel]
    input logic [CONN_P-1:0][RSUBS_P-1:0] ni_inj_free,

    // credits carried by an arriving flit, from the eject unit
    input logic                              ej_inj_credit_valid,
    input logic             [NOC_PEER_W-1:0] ej_inj_credit_peer,
    // A memory NI sends two sub-channels and leaves the third credit field unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_noc_credits_t                  ej_inj_credits,
    /* verilator lint_on UNUSEDSIGNAL */

    // router local input
    output bfy_noc_flit_t inj_router_flit,

    // monitor
    input  logic                                     regs_inj_mon_en,
    // flow bounds of this NI's flows, by connection
    input  logic         [CONN_P-1:0][NOC_LAT_W-1:0] regs_inj_bound,
    // latency of a sent flit, registered
    output bfy_noc_lat_t                             inj_regs_lat,
    // violations counted, registered
    output logic         [CONN_P-1:0][          1:0] inj_regs_viol_inc,

    // every credit counter at its depth and nothing owed
    output logic inj_regs_idle
);

  localparam logic IS_MEM = node_is_mem(NODE_P, NX_P, NY_P);
  localparam int unsigned PTR_W = (SUBS_P > 1) ? $clog2(SUBS_P) : 1;
  localparam logic [NOC_CREDIT_W-1:0] DEPTH = NOC_CREDIT_W'(NOC_DST_DEPTH);
  localparam logic [SUBS_P-1:0] SUB_ONE = SUBS_P'(1'b1);
  localparam logic [NOC_NODE_W-1:0] NODE_ID = NOC_NODE_W'(NODE_P);

  // A wait is the age plus the path delay, one bit wider than a bound, so
  // that a saturated wait never equals a bound.
  localparam int unsigned WAIT_W = NOC_LAT_W + 1;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [NOC_LAT_W-1:0] LAT_MAX = '1;

  typedef logic [NOC_CREDIT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [$bits(bfy_noc_kind_e)-1:0] kind_t;

  // check the parameters against the node kind
  if (CONN_P != (IS_MEM ? NX_P * (NY_P - 1) : NX_P)) begin : g_conn_check
    $error("bfy_noc_inject: CONN_P does not match the node kind");
  end
  if (SUBS_P != (IS_MEM ? NOC_RSP_SUBS : NOC_REQ_SUBS)) begin : g_subs_check
    $error("bfy_noc_inject: SUBS_P does not match the node kind");
  end
  if (RSUBS_P != (IS_MEM ? NOC_REQ_SUBS : NOC_RSP_SUBS)) begin : g_rsubs_check
    $error("bfy_noc_inject: RSUBS_P does not match the node kind");
  end

  // node of the other end of a connection
  function automatic int unsigned peer_node(input int unsigned peer);
    return IS_MEM ? req_node(peer, NX_P, NY_P) : mem_node(peer, NX_P, NY_P);
  endfunction

  function automatic kind_t sub_kind(input int unsigned sub);
    if (IS_MEM) begin
      return (sub == SUB_R) ? KIND_R : KIND_B;
    end
    if (sub == SUB_AR) begin
      return KIND_AR;
    end
    return (sub == SUB_AW) ? KIND_AW : KIND_W;
  endfunction

  typedef logic [CONN_P-1:0][NOC_XY_W-1:0] conn_xy_t;

  // destination coordinates by connection
  function automatic conn_xy_t dst_x_of_conn();
    conn_xy_t coord;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      coord[c] = NOC_XY_W'(peer_node(c) % NX_P);
    end
    return coord;
  endfunction

  function automatic conn_xy_t dst_y_of_conn();
    conn_xy_t coord;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      coord[c] = NOC_XY_W'(peer_node(c) / NX_P);
    end
    return coord;
  endfunction

  localparam conn_xy_t DST_X = dst_x_of_conn();
  localparam conn_xy_t DST_Y = dst_y_of_conn();

  // slot after this one, modulo the period
  function automatic logic [NOC_SLOT_W-1:0] slot_after(input logic [NOC_SLOT_W-1:0] slot,
                                                       input logic [NOC_PERIOD_W-1:0] period);
    logic [NOC_PERIOD_W-1:0] next;
    next = NOC_PERIOD_W'(slot) + 1'b1;
    return (next >= period) ? '0 : next[NOC_SLOT_W-1:0];
  endfunction

  logic           [NOC_SLOT_W-1:0]              slot_q;
  logic           [NOC_SLOT_W-1:0]              slot_d;
  logic           [NOC_SLOT_W-1:0]              ahead_slot;
  bfy_noc_entry_t                               ahead_entry;
  bfy_noc_entry_t                               first_entry;
  logic                                         primed_q;
  logic           [    CONN_P-1:0]              ahead_conn;
  logic           [    CONN_P-1:0]              first_conn;
  logic           [    CONN_P-1:0]              next_conn_q;
  logic           [NOC_PEER_W-1:0]              next_peer_q;
  logic           [    CONN_P-1:0]              slot_conn;
  logic           [NOC_PEER_W-1:0]              slot_peer;

  logic           [    CONN_P-1:0][ SUBS_P-1:0] eligible;
  logic           [    CONN_P-1:0][ SUBS_P-1:0] winner;
  logic           [    CONN_P-1:0][ SUBS_P-1:0] grant;
  logic           [    CONN_P-1:0][  PTR_W-1:0] rr_q;
  logic           [    CONN_P-1:0][  PTR_W-1:0] rr_d;
  logic           [    CONN_P-1:0]              rr_en;
  logic           [    CONN_P-1:0]              owed_any;
  logic           [    CONN_P-1:0]              conn_send;

  count_t         [    CONN_P-1:0][ SUBS_P-1:0] credit_q;
  count_t         [    CONN_P-1:0][ SUBS_P-1:0] credit_d;
  logic           [    CONN_P-1:0][ SUBS_P-1:0] credit_en;
  count_t         [    CONN_P-1:0][ SUBS_P-1:0] credit_back;
  count_t         [    CONN_P-1:0][RSUBS_P-1:0] owed_q;
  count_t         [    CONN_P-1:0][RSUBS_P-1:0] owed_d;
  logic           [    CONN_P-1:0][RSUBS_P-1:0] owed_en;

  bfy_noc_flit_t                                flit_d;
  kind_t                                        flit_kind;
  bfy_noc_flit_t                                flit_q;
  logic                                         flit_en;

  wait_t          [    CONN_P-1:0][ SUBS_P-1:0] wait_q;
  wait_t          [    CONN_P-1:0][ SUBS_P-1:0] wait_d;
  logic           [    CONN_P-1:0][ SUBS_P-1:0] wait_en;
  wait_t          [    CONN_P-1:0]              viol_wait;
  logic           [    CONN_P-1:0][ SUBS_P-1:0] viol;
  logic           [    CONN_P-1:0][        1:0] viol_inc_d;
  logic           [    CONN_P-1:0][        1:0] viol_inc_q;
  wait_t                                        sent_wait;
  bfy_noc_lat_t                                 lat_d;
  bfy_noc_lat_t                                 lat_q;

  // advance the slot counter
  assign slot_d = regs_inj_start ? '0 : slot_after(slot_q, regs_inj_period);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  assign inj_regs_slot = slot_q;

  // The entry decided in the next cycle is read and decoded one cycle early to
  // keep the table mux off the choice path. The first cycle after reset has no
  // early read, so it decodes the entry after slot 0 directly.
  assign ahead_slot = slot_after(slot_d, regs_inj_period);
  assign ahead_entry = regs_inj_table[ahead_slot];
  assign first_entry = regs_inj_table[slot_after('0, regs_inj_period)];

  for (genvar c = 0; c < CONN_P; c++) begin : g_decode
    localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(c);

    assign ahead_conn[c] = ahead_entry.valid && (ahead_entry.peer == PEER);
    assign first_conn[c] = first_entry.valid && (first_entry.peer == PEER);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q    <= 1'b0;
      next_conn_q <= '0;
      next_peer_q <= '0;
    end else begin
      primed_q    <= 1'b1;
      next_conn_q <= ahead_conn;
      next_peer_q <= ahead_entry.peer;
    end
  end

  assign slot_conn = primed_q ? next_conn_q : first_conn;
  assign slot_peer = primed_q ? next_peer_q : first_entry.peer;

  // choose a head per connection, round robin from its pointer
  for (genvar c = 0; c < CONN_P; c++) begin : g_choose
    logic [SUBS_P-1:0] upper;
    logic [SUBS_P-1:0] pick;
    logic              upper_any;

    for (genvar s = 0; s < SUBS_P; s++) begin : g_sub
      assign eligible[c][s] = ni_inj_head_valid[c][s] && (credit_q[c][s] != '0);
    end

    assign upper = eligible[c] & ~((SUB_ONE << rr_q[c]) - SUB_ONE);
    assign upper_any = (upper != '0);
    assign pick = upper_any ? upper : eligible[c];

    always_comb begin
      winner[c] = '0;
      rr_d[c]   = '0;
      for (int unsigned s = 0; s < SUBS_P; s++) begin
        if (pick[s] && (winner[c] == '0)) begin
          winner[c][s] = 1'b1;
          rr_d[c]      = (s == SUBS_P - 1) ? '0 : PTR_W'(s + 1);
        end
      end
    end

    assign grant[c] = slot_conn[c] ? winner[c] : '0;
    assign owed_any[c] = (owed_q[c] != '0);
    assign conn_send[c] = slot_conn[c] && ((eligible[c] != '0) || owed_any[c]);
    assign rr_en[c] = slot_conn[c] && (eligible[c] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rr_q[c] <= '0;
      end else if (rr_en[c]) begin
        rr_q[c] <= rr_d[c];
      end
    end
  end

  assign inj_ni_head_pop = grant;

  // count credits per sub-channel sent
  for (genvar c = 0; c < CONN_P; c++) begin : g_credit
    localparam logic [NOC_PEER_W-1:0] PEER = NOC_PEER_W'(c);

    for (genvar s = 0; s < SUBS_P; s++) begin : g_sub
      assign credit_back[c][s] = (ej_inj_credit_valid && (ej_inj_credit_peer == PEER)) ?
          ej_inj_credits[s] : '0;
      assign credit_d[c][s] = credit_q[c][s] - count_t'(grant[c][s]) + credit_back[c][s];
      assign credit_en[c][s] = grant[c][s] || (credit_back[c][s] != '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q[c][s] <= DEPTH;
        end else if (credit_en[c][s]) begin
          credit_q[c][s] <= credit_d[c][s];
        end
      end
    end

    // count credits owed per sub-channel received
    for (genvar r = 0; r < RSUBS_P; r++) begin : g_owed
      assign owed_d[c][r]  = (conn_send[c] ? '0 : owed_q[c][r]) + count_t'(ni_inj_free[c][r]);
      assign owed_en[c][r] = conn_send[c] || ni_inj_free[c][r];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q[c][r] <= '0;
        end else if (owed_en[c][r]) begin
          owed_q[c][r] <= owed_d[c][r];
        end
      end
    end
  end

  // build the flit, all zero in an empty slot
  always_comb begin
    flit_d = '0;
    flit_kind = '0;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      if (conn_send[c]) begin
        flit_d.valid = 1'b1;
        flit_d.dst_x = flit_d.dst_x | DST_X[c];
        flit_d.dst_y = flit_d.dst_y | DST_Y[c];
        flit_d.src   = NODE_ID;
        for (int unsigned r = 0; r < RSUBS_P; r++) begin
          flit_d.credits[r] = flit_d.credits[r] | owed_q[c][r];
        end
      end
      for (int unsigned s = 0; s < SUBS_P; s++) begin
        if (grant[c][s]) begin
          flit_kind      = flit_kind | sub_kind(s);
          flit_d.payload = flit_d.payload | ni_inj_head_payload[c][s];
        end
      end
    end
    flit_d.kind = bfy_noc_kind_e'(flit_kind);
  end

  assign flit_en = flit_d.valid || flit_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_q <= '0;
    end else if (flit_en) begin
      flit_q <= flit_d;
    end
  end

  assign inj_router_flit = flit_q;

  // age every eligible head, kept as age plus path delay
  for (genvar c = 0; c < CONN_P; c++) begin : g_wait
    localparam wait_t DELAY = WAIT_W'(path_delay(NODE_P, peer_node(c), NX_P));

    for (genvar s = 0; s < SUBS_P; s++) begin : g_sub
      always_comb begin
        wait_d[c][s] = DELAY;
        if (eligible[c][s] && !grant[c][s]) begin
          wait_d[c][s] = (wait_q[c][s] == WAIT_MAX) ? WAIT_MAX : wait_q[c][s] + 1'b1;
        end
      end

      assign wait_en[c][s] = eligible[c][s] || (wait_q[c][s] != DELAY);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q[c][s] <= DELAY;
        end else if (wait_en[c][s]) begin
          wait_q[c][s] <= wait_d[c][s];
        end
      end

      assign viol[c][s] = regs_inj_mon_en && eligible[c][s] && (wait_q[c][s] == viol_wait[c]);
    end

    // A head counts once its age reaches the bound less the delay, or at once
    // when the bound does not exceed the delay.
    assign viol_wait[c] = (WAIT_W'(regs_inj_bound[c]) > DELAY) ? WAIT_W'(regs_inj_bound[c]) : DELAY;

    always_comb begin
      viol_inc_d[c] = '0;
      for (int unsigned s = 0; s < SUBS_P; s++) begin
        viol_inc_d[c] = viol_inc_d[c] + 2'(viol[c][s]);
      end
    end
  end

  // latency of the sent head, its age plus one plus the path delay
  always_comb begin
    sent_wait = '0;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      for (int unsigned s = 0; s < SUBS_P; s++) begin
        if (grant[c][s]) begin
          sent_wait = sent_wait | wait_q[c][s];
        end
      end
    end
  end

  always_comb begin
    lat_d           = '0;
    lat_d.lat_valid = regs_inj_mon_en && (grant != '0);
    lat_d.lat_peer  = slot_peer;
    lat_d.latency   = (sent_wait >= WAIT_W'(LAT_MAX)) ? LAT_MAX : NOC_LAT_W'(sent_wait + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_q      <= '0;
      viol_inc_q <= '0;
    end else begin
      lat_q.lat_valid <= lat_d.lat_valid;
      if (lat_d.lat_valid) begin
        lat_q.lat_peer <= lat_d.lat_peer;
        lat_q.latency  <= lat_d.latency;
      end
      viol_inc_q <= viol_inc_d;
    end
  end

  assign inj_regs_lat = lat_q;
  assign inj_regs_viol_inc = viol_inc_q;

  // idle once every credit is home and nothing is owed
  always_comb begin
    inj_regs_idle = 1'b1;
    for (int unsigned c = 0; c < CONN_P; c++) begin
      for (int unsigned s = 0; s < SUBS_P; s++) begin
        if (credit_q[c][s] != DEPTH) begin
          inj_regs_idle = 1'b0;
        end
      end
      if (owed_any[c]) begin
        inj_regs_idle = 1'b0;
      end
    end
  end

endmodule
