// NoC schedule checker

module bfy_noc_check
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P       = NOC_NX,
    parameter  int unsigned NY_P       = NOC_NY,
    localparam int unsigned NUM_NODE_P = NX_P * NY_P
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  bfy_noc_table_t      [  NUM_NODE_P-1:0] regs_check_table,
    input  logic                [NOC_PERIOD_W-1:0] regs_check_period,
    // pulse: walk the tables
    input  logic                                   regs_check_start,
    output logic                                   check_regs_busy,
    // pulse: result valid
    output logic                                   check_regs_done,
    output logic                                   check_regs_pass,
    output bfy_noc_check_info_t                    check_regs_info
);

  localparam int unsigned MEM_ROW = NY_P / 2;
  localparam int unsigned NUM_REQ = NX_P * (NY_P - 1);
  localparam int unsigned NUM_CONN = NUM_REQ * NX_P;
  localparam int unsigned HOP_MAX = (NX_P - 1) + (NY_P - 1);
  localparam int unsigned STEP_W = $clog2(HOP_MAX + 1);
  localparam logic [NOC_NODE_W-1:0] LAST_NODE = NOC_NODE_W'(NUM_NODE_P - 1);
  localparam logic [NOC_XY_W-1:0] LAST_X = NOC_XY_W'(NX_P - 1);
  localparam logic [NOC_XY_W-1:0] MEM_Y = NOC_XY_W'(MEM_ROW);
  localparam logic [NOC_PERIOD_W-1:0] PERIOD_ONE = NOC_PERIOD_W'(1'b1);
  localparam logic [NOC_PEER_W:0] NUM_REQ_PEERS = (NOC_PEER_W + 1)'(NUM_REQ);
  localparam logic [NOC_PEER_W:0] NUM_CH_PEERS = (NOC_PEER_W + 1)'(NX_P);
  localparam int unsigned NODE_IDX_W = (NUM_NODE_P > 1) ? $clog2(NUM_NODE_P) : 1;

  typedef logic [NOC_XY_W-1:0] coord_t;
  typedef logic [NOC_SLOT_W-1:0] slot_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [HOP_MAX:0] steps_t;
  typedef logic [NOC_NUM_PORT-1:0] port_mask_t;
  typedef port_mask_t [NUM_NODE_P-1:0] node_marks_t;

  // check the mesh against the package widths
  if (NUM_NODE_P > (1 << NOC_NODE_W) || NX_P > (1 << NOC_XY_W) || NY_P > (1 << NOC_XY_W))
  begin : g_mesh_check
    $error("bfy_noc_check: mesh does not fit the package widths");
  end
  if (NUM_CONN > (1 << NOC_CONN_W) || NUM_REQ > (1 << NOC_PEER_W)) begin : g_conn_check
    $error("bfy_noc_check: connections do not fit the package widths");
  end

  // requestor coordinates by requestor index
  function automatic coord_t req_x(input int unsigned req);
    return NOC_XY_W'(req_node(req, NX_P, NY_P) % NX_P);
  endfunction

  function automatic coord_t req_y(input int unsigned req);
    return NOC_XY_W'(req_node(req, NX_P, NY_P) / NX_P);
  endfunction

  function automatic step_t distance(input coord_t from, input coord_t to);
    return STEP_W'((from > to) ? from - to : to - from);
  endfunction

  function automatic slot_t next_time(input slot_t now, input logic [NOC_PERIOD_W-1:0] period);
    return ({1'b0, now} + 1'b1 == period) ? '0 : now + 1'b1;
  endfunction

  // cycles (k + 1) mod P of the path steps k for slot 0
  function automatic slot_t [HOP_MAX:0] start_times(input logic [NOC_PERIOD_W-1:0] period);
    slot_t now;
    now = (period == PERIOD_ONE) ? '0 : NOC_SLOT_W'(1'b1);
    for (int unsigned step = 0; step <= HOP_MAX; step++) begin
      start_times[step] = now;
      now = next_time(now, period);
    end
  endfunction

  function automatic logic between(input coord_t value, input coord_t ends_a, input coord_t ends_b);
    return (ends_a <= ends_b) ? (value >= ends_a && value <= ends_b)
                              : (value >= ends_b && value <= ends_a);
  endfunction

  // walk state
  logic walk_q;
  slot_t walk_slot_q;
  logic [NOC_NODE_W-1:0] walk_node_q;
  coord_t walk_x_q;
  coord_t walk_y_q;
  logic [NOC_PERIOD_W-1:0] period_q;
  slot_t [HOP_MAX:0] walk_time_q;
  logic walk_last;
  logic walk_slot_end;

  // walked entry
  bfy_noc_entry_t walk_entry;
  logic walk_is_mem;
  logic walk_peer_ok;
  logic walk_hit;
  coord_t walk_dst_x;
  coord_t walk_dst_y;
  logic [NOC_CONN_W-1:0] walk_conn;
  logic [NUM_CONN-1:0] has_request_q;
  logic [NUM_CONN-1:0] has_response_q;

  // marking stage
  logic mark_valid_q;
  logic mark_hit_q;
  slot_t mark_slot_q;
  coord_t mark_src_x_q;
  coord_t mark_src_y_q;
  coord_t mark_dst_x_q;
  coord_t mark_dst_y_q;
  logic [NOC_CONN_W-1:0] mark_conn_q;
  slot_t [HOP_MAX:0] mark_time_q;
  node_marks_t [NOC_SLOTS-1:0] marks_q;
  node_marks_t [NOC_SLOTS-1:0] marks_set;
  logic [NUM_NODE_P-1:0] router_on_path;
  logic [NUM_NODE_P-1:0] router_taken;
  bfy_noc_port_e [NUM_NODE_P-1:0] router_port;
  step_t [NUM_NODE_P-1:0] router_step;
  slot_t [NUM_NODE_P-1:0] router_time;
  logic [HOP_MAX:0] step_taken;
  logic coll_now;
  bfy_noc_check_info_t coll_now_info;
  logic coll_found_q;
  bfy_noc_check_info_t coll_info_q;
  logic mark_last;

  // result
  logic [2*NUM_CONN-1:0] flow_missing;
  logic missing_any;
  bfy_noc_check_info_t missing_info;
  logic done_q;
  logic pass_q;
  bfy_noc_check_info_t info_q;

  assign walk_slot_end = (walk_node_q == LAST_NODE);
  assign walk_last = walk_slot_end && ({1'b0, walk_slot_q} + 1'b1 == period_q);

  // advance the walk, slot-major, one node per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      walk_slot_q <= '0;
      walk_node_q <= '0;
      walk_x_q <= '0;
      walk_y_q <= '0;
      period_q <= '0;
      walk_time_q <= '0;
    end else if (regs_check_start) begin
      walk_q <= 1'b1;
      walk_slot_q <= '0;
      walk_node_q <= '0;
      walk_x_q <= '0;
      walk_y_q <= '0;
      period_q <= regs_check_period;
      walk_time_q <= start_times(regs_check_period);
    end else if (walk_q) begin
      walk_q <= !walk_last;
      if (walk_slot_end) begin
        walk_slot_q <= walk_slot_q + 1'b1;
        walk_node_q <= '0;
        walk_x_q <= '0;
        walk_y_q <= '0;
        for (int unsigned step = 0; step <= HOP_MAX; step++) begin
          walk_time_q[step] <= next_time(walk_time_q[step], period_q);
        end
      end else begin
        walk_node_q <= walk_node_q + 1'b1;
        walk_x_q <= (walk_x_q == LAST_X) ? '0 : walk_x_q + 1'b1;
        walk_y_q <= (walk_x_q == LAST_X) ? walk_y_q + 1'b1 : walk_y_q;
      end
    end
  end

  // read the entry and find its destination and connection
  always_comb begin
    walk_entry = regs_check_table[walk_node_q[NODE_IDX_W-1:0]][walk_slot_q];
    walk_is_mem = (walk_y_q == MEM_Y);
    walk_peer_ok = {1'b0, walk_entry.peer} < (walk_is_mem ? NUM_REQ_PEERS : NUM_CH_PEERS);
    walk_hit = walk_q && walk_entry.valid && walk_peer_ok;
    walk_dst_x = NOC_XY_W'(walk_entry.peer);
    walk_dst_y = MEM_Y;
    walk_conn = '0;
    if (walk_is_mem) begin
      walk_dst_x = '0;
      walk_dst_y = '0;
      for (int unsigned req = 0; req < NUM_REQ; req++) begin
        if (walk_entry.peer == NOC_PEER_W'(req)) begin
          walk_dst_x = req_x(req);
          walk_dst_y = req_y(req);
          walk_conn  = NOC_CONN_W'(req * NX_P) + NOC_CONN_W'(walk_x_q);
        end
      end
    end else begin
      for (int unsigned node = 0; node < NUM_NODE_P; node++) begin
        if (walk_node_q == NOC_NODE_W'(node) && !node_is_mem(node, NX_P, NY_P)) begin
          walk_conn = NOC_CONN_W'(node_unit(node, NX_P, NY_P) * NX_P) +
              NOC_CONN_W'(walk_entry.peer);
        end
      end
    end
  end

  // record the flows that own a slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_request_q  <= '0;
      has_response_q <= '0;
    end else if (regs_check_start) begin
      has_request_q  <= '0;
      has_response_q <= '0;
    end else if (walk_hit) begin
      for (int unsigned conn = 0; conn < NUM_CONN; conn++) begin
        if (walk_conn == NOC_CONN_W'(conn)) begin
          has_request_q[conn]  <= has_request_q[conn] || !walk_is_mem;
          has_response_q[conn] <= has_response_q[conn] || walk_is_mem;
        end
      end
    end
  end

  // hand the entry to the marking stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_hit_q   <= 1'b0;
    end else if (regs_check_start) begin
      mark_valid_q <= 1'b0;
      mark_hit_q   <= 1'b0;
    end else begin
      mark_valid_q <= walk_q;
      mark_hit_q   <= walk_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_q) begin
      mark_slot_q  <= walk_slot_q;
      mark_src_x_q <= walk_x_q;
      mark_src_y_q <= walk_y_q;
      mark_dst_x_q <= walk_dst_x;
      mark_dst_y_q <= walk_dst_y;
      mark_conn_q  <= walk_conn;
      mark_time_q  <= walk_time_q;
    end
  end

  // place the path on every router: its output port, step and cycle
  for (genvar node = 0; node < NUM_NODE_P; node++) begin : g_router
    localparam coord_t ROUTER_X = NOC_XY_W'(node % NX_P);
    localparam coord_t ROUTER_Y = NOC_XY_W'(node / NX_P);

    always_comb begin
      router_on_path[node] = mark_hit_q &&
          (((ROUTER_Y == mark_src_y_q) && between(ROUTER_X, mark_src_x_q, mark_dst_x_q)) ||
           ((ROUTER_X == mark_dst_x_q) && between(ROUTER_Y, mark_src_y_q, mark_dst_y_q)));
      router_port[node] = route_port(ROUTER_X, ROUTER_Y, mark_dst_x_q, mark_dst_y_q);
      router_step[node] = distance(ROUTER_X, mark_src_x_q) + distance(ROUTER_Y, mark_src_y_q);
      router_time[node] = mark_time_q[router_step[node]];
      router_taken[node] = router_on_path[node] && marks_q[router_time[node]][node][router_port[node]];
    end

    for (genvar slot = 0; slot < NOC_SLOTS; slot++) begin : g_slot
      localparam slot_t SLOT_ID = NOC_SLOT_W'(slot);

      for (genvar port = 0; port < NOC_NUM_PORT; port++) begin : g_port
        localparam bfy_noc_port_e PORT_ID = bfy_noc_port_e'(port);

        assign marks_set[slot][node][port] = router_on_path[node]
            && (router_time[node] == SLOT_ID)
            && (router_port[node] == PORT_ID);
      end
    end
  end

  // mark the outputs the flit holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_q <= '0;
    end else if (regs_check_start) begin
      marks_q <= '0;
    end else if (mark_hit_q) begin
      marks_q <= marks_q | marks_set;
    end
  end

  // take the first marked output in path order
  always_comb begin
    step_taken = '0;
    for (int unsigned node = 0; node < NUM_NODE_P; node++) begin
      if (router_taken[node]) begin
        step_taken[router_step[node]] = 1'b1;
      end
    end
    coll_now = |step_taken;
    coll_now_info = '0;
    coll_now_info.kind = CHECK_COLLISION;
    coll_now_info.slot = mark_slot_q;
    coll_now_info.conn = mark_conn_q;
    for (int unsigned node = 0; node < NUM_NODE_P; node++) begin
      if (router_taken[node]
          && (step_taken & ((steps_t'(1'b1) << router_step[node]) - 1'b1)) == '0) begin
        coll_now_info.node = NOC_NODE_W'(node);
        coll_now_info.port = router_port[node];
      end
    end
  end

  // keep the first collision of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coll_found_q <= 1'b0;
    end else if (regs_check_start) begin
      coll_found_q <= 1'b0;
    end else if (coll_now) begin
      coll_found_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (coll_now && !coll_found_q) begin
      coll_info_q <= coll_now_info;
    end
  end

  // find the first flow without a slot, request before response
  always_comb begin
    for (int unsigned conn = 0; conn < NUM_CONN; conn++) begin
      flow_missing[2*conn]   = !has_request_q[conn];
      flow_missing[2*conn+1] = !has_response_q[conn];
    end
    missing_any  = |flow_missing;
    missing_info = '0;
    for (int unsigned flow = 2 * NUM_CONN; flow > 0; flow --) begin
      if (flow_missing[flow-1]) begin
        missing_info.kind = ((flow - 1) % 2 == 0) ? CHECK_NO_REQUEST : CHECK_NO_RESPONSE;
        missing_info.conn = NOC_CONN_W'((flow - 1) / 2);
      end
    end
  end

  // The last marking cycle settles the result, and it shows one cycle later
  // with the done pulse.
  assign mark_last = mark_valid_q && !walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      pass_q <= 1'b0;
      info_q <= '0;
    end else begin
      done_q <= mark_last && !regs_check_start;
      if (mark_last && !regs_check_start) begin
        pass_q <= !coll_found_q && !coll_now && !missing_any;
        if (coll_found_q) begin
          info_q <= coll_info_q;
        end else if (coll_now) begin
          info_q <= coll_now_info;
        end else if (missing_any) begin
          info_q <= missing_info;
        end else begin
          info_q <= '0;
        end
      end
    end
  end

  assign check_regs_busy = walk_q || mark_valid_q || done_q;
  assign check_regs_done = done_q;
  assign check_regs_pass = pass_q;
  assign check_regs_info = info_q;

endmodule
