// NoC register file

module bfy_noc_regs
  import bfy_pkg::APB_ADDR_W;
  import bfy_pkg::APB_DATA_W;
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P       = NOC_NX,
    parameter  int unsigned NY_P       = NOC_NY,
    localparam int unsigned NUM_NODE_P = NX_P * NY_P,
    localparam int unsigned NUM_FLOW_P = 2 * NX_P * (NY_P - 1) * NX_P
) (
    input logic clk,
    input logic rst_n,

    // requests from the APB bridge
    input  logic                  bridge_regs_req_valid,
    input  logic                  bridge_regs_req_write,
    // Byte address bits 1:0 are ignored, every register is a whole word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] bridge_regs_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] bridge_regs_req_wdata,
    input  logic [           3:0] bridge_regs_req_strb,
    output logic [APB_DATA_W-1:0] regs_bridge_resp_rdata,
    output logic                  regs_bridge_resp_err,

    // configuration
    output bfy_noc_table_t [    NUM_NODE_P-1:0]                regs_noc_table,
    output logic           [  NOC_PERIOD_W-1:0]                regs_noc_period,
    output logic           [NOC_CHAN_POS_W-1:0]                regs_noc_chan_pos,
    output logic                                               regs_noc_run,
    output logic                                               regs_noc_mon_en,
    output logic           [    NUM_FLOW_P-1:0][NOC_LAT_W-1:0] regs_noc_bound,

    // start, before the start stages
    output logic regs_check_start,
    output logic regs_noc_start,

    // schedule checker
    input logic                check_regs_busy,
    input logic                check_regs_done,
    input logic                check_regs_pass,
    input bfy_noc_check_info_t check_regs_info,

    // every NI idle and every router empty
    input logic mesh_regs_idle,

    // collisions in operation, by node
    input logic [NUM_NODE_P-1:0]                 router_regs_coll,
    input logic [NUM_NODE_P-1:0][NOC_PORT_W-1:0] router_regs_coll_port,

    // monitor events, by flow
    input logic [NUM_FLOW_P-1:0]                ni_regs_lat_valid,
    input logic [NUM_FLOW_P-1:0][NOC_LAT_W-1:0] ni_regs_latency,
    input logic [NUM_FLOW_P-1:0][          1:0] ni_regs_viol_inc,

    output logic irq
);

  localparam int unsigned NUM_REQ_P = NX_P * (NY_P - 1);
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned VIOL_WORDS = (NUM_FLOW_P + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned VIOL_PAD_W = 2 * APB_DATA_W;
  localparam int unsigned MAX_VIOL_WORDS = 2;
  localparam int unsigned NUM_ERR = ERR_COLL + 1;
  localparam int unsigned REGION_W = 4;
  localparam int unsigned FLOW_INDEX_W = 6;
  localparam int unsigned NODE_INDEX_W = 4;
  localparam int unsigned TABLE_WORD_INDEX_W = 2;

  // word addresses of the single registers
  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(NOC_REG_ID / 4);
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(NOC_REG_CTRL / 4);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(NOC_REG_STATUS / 4);
  localparam logic [WORD_W-1:0] WORD_ERR = WORD_W'(NOC_REG_ERR / 4);
  localparam logic [WORD_W-1:0] WORD_CHECK_INFO = WORD_W'(NOC_REG_CHECK_INFO / 4);
  localparam logic [WORD_W-1:0] WORD_COLL_INFO = WORD_W'(NOC_REG_COLL_INFO / 4);
  localparam logic [WORD_W-1:0] WORD_PERIOD = WORD_W'(NOC_REG_PERIOD / 4);
  localparam logic [WORD_W-1:0] WORD_CHAN_POS = WORD_W'(NOC_REG_CHAN_POS / 4);
  localparam logic [WORD_W-1:0] WORD_VIOL_BITS = WORD_W'(NOC_REG_VIOL_BITS / 4);

  // The arrays sit on 256-byte boundaries, so the upper word bits pick the
  // array and the lower bits the element.
  localparam int unsigned ARRAY_SHIFT = 6;
  localparam logic [REGION_W-1:0] ARRAY_TABLE = REGION_W'(NOC_REG_TABLE / 4 >> ARRAY_SHIFT);
  localparam logic [REGION_W-1:0] ARRAY_BOUND = REGION_W'(NOC_REG_BOUND / 4 >> ARRAY_SHIFT);
  localparam logic [REGION_W-1:0] ARRAY_MAXLAT = REGION_W'(NOC_REG_MAXLAT / 4 >> ARRAY_SHIFT);
  localparam logic [REGION_W-1:0] ARRAY_VIOL_CNT = REGION_W'(NOC_REG_VIOL_CNT / 4 >> ARRAY_SHIFT);

  // writable bits
  localparam logic [APB_DATA_W-1:0] ALL_ONES = '1;
  localparam logic [APB_DATA_W-1:0] ONE = 1;
  localparam logic [APB_DATA_W-1:0] CTRL_MASK = (ONE << CTRL_RUN) | (ONE << CTRL_MON_EN) |
      (ONE << CTRL_MON_CLEAR) | (ONE << CTRL_IE_CHECK) | (ONE << CTRL_IE_COLL) |
      (ONE << CTRL_IE_VIOL);
  localparam logic [APB_DATA_W-1:0] ERR_MASK = ~(ALL_ONES << NUM_ERR);
  localparam logic [APB_DATA_W-1:0] PERIOD_MASK = ~(ALL_ONES << NOC_PERIOD_W);
  localparam logic [APB_DATA_W-1:0] CHAN_POS_MASK = ~(ALL_ONES << NOC_CHAN_POS_W);
  localparam logic [APB_DATA_W-1:0] BOUND_MASK = ~(ALL_ONES << NOC_LAT_W);

  typedef bfy_noc_table_t [NUM_NODE_P-1:0] node_tables_t;
  typedef logic [NUM_NODE_P-1:0][NOC_TABLE_WORDS-1:0][APB_DATA_W-1:0] node_words_t;
  typedef logic [MAX_VIOL_WORDS-1:0][APB_DATA_W-1:0] viol_words_t;

  localparam logic [VIOL_PAD_W-1:0] VIOL_FLOWS = {VIOL_PAD_W{1'b1}} >> (VIOL_PAD_W - NUM_FLOW_P);
  localparam viol_words_t VIOL_WRITE_MASK = viol_words_t'(VIOL_FLOWS);
  typedef logic [NUM_FLOW_P-1:0][NOC_LAT_W-1:0] flow_bounds_t;

  // Reset schedule of the 2 x 2 mesh that the proofs build, with one slot
  // per flow. Its tables pass the checker walk and the credit rule at four
  // credits. Found by scripts/noc_schedule.py with the options --nx 2
  // --ny 2 --period 5 --slots 1, and written in the package's layout.
  localparam logic [NOC_PERIOD_W-1:0] PERIOD_RESET_2X2 = 6'd5;

  localparam bfy_noc_table_t [3:0] TABLE_RESET_2X2 = '{
      3: bfy_noc_table_t'(128'h00000000_00000000_00000000_00080009),
      2: bfy_noc_table_t'(128'h00000000_00000000_00000000_00000890),
      1: bfy_noc_table_t'(128'h00000000_00000000_00000000_00000809),
      0: bfy_noc_table_t'(128'h00000000_00000000_00000000_00080900)
  };

  localparam logic [7:0][NOC_LAT_W-1:0] BOUND_RESET_2X2 = '{
      7: 12'd13,
      6: 12'd14,
      5: 12'd14,
      4: 12'd13,
      3: 12'd18,
      2: 12'd19,
      1: 12'd19,
      0: 12'd18
  };

  localparam bit MESH_2X2 = (NX_P == 2) && (NY_P == 2);
  localparam bit MESH_FULL = (NX_P == NOC_NX) && (NY_P == NOC_NY);

  // Stop the build for a mesh without a checked reset schedule.
  if ((!MESH_2X2 && !MESH_FULL) || (NUM_FLOW_P > VIOL_PAD_W)) begin : g_mesh_unsupported
    $error("bfy_noc_regs: no reset schedule for this mesh size");
  end

  function automatic node_tables_t table_reset();
    node_tables_t tables;
    for (int unsigned n = 0; n < NUM_NODE_P; n++) begin
      tables[n] = MESH_2X2 ? TABLE_RESET_2X2[n%4] : NOC_TABLE_RESET[n%NOC_NUM_NODE];
    end
    return tables;
  endfunction

  function automatic flow_bounds_t bound_reset();
    flow_bounds_t bounds;
    for (int unsigned f = 0; f < NUM_FLOW_P; f++) begin
      bounds[f] = MESH_2X2 ? BOUND_RESET_2X2[f%8] : NOC_BOUND_RESET[f%NOC_NUM_FLOW];
    end
    return bounds;
  endfunction

  // peers that exist at every node, channels at a requestor node and
  // requestors at a memory node
  function automatic logic [NUM_NODE_P-1:0][NOC_PEER_W:0] peer_counts();
    logic [NUM_NODE_P-1:0][NOC_PEER_W:0] counts;
    for (int unsigned n = 0; n < NUM_NODE_P; n++) begin
      counts[n] = (NOC_PEER_W + 1)'(node_is_mem(n, NX_P, NY_P) ? NUM_REQ_P : NX_P);
    end
    return counts;
  endfunction

  localparam node_tables_t TABLE_RESET = table_reset();
  localparam flow_bounds_t BOUND_RESET = bound_reset();
  localparam logic [NOC_PERIOD_W-1:0] PERIOD_RESET = MESH_2X2 ? PERIOD_RESET_2X2 : NOC_PERIOD_RESET;
  localparam logic [NUM_NODE_P-1:0][NOC_PEER_W:0] PEER_COUNT = peer_counts();

  typedef enum logic [3:0] {
    REGION_NONE,
    REGION_ID,
    REGION_CTRL,
    REGION_STATUS,
    REGION_ERR,
    REGION_CHECK_INFO,
    REGION_COLL_INFO,
    REGION_PERIOD,
    REGION_CHAN_POS,
    REGION_VIOL_BITS,
    REGION_TABLE,
    REGION_BOUND,
    REGION_MAXLAT,
    REGION_VIOL_CNT
  } region_e;

  // configuration and control state
  node_words_t table_q;
  logic [NOC_PERIOD_W-1:0] period_q;
  logic [NOC_CHAN_POS_W-1:0] chan_pos_q;
  flow_bounds_t bound_q;
  logic run_q;
  logic mon_en_q;
  logic ie_check_q;
  logic ie_coll_q;
  logic ie_viol_q;

  // start sequence and status
  logic start_wanted_q;
  logic noc_start_q;
  logic idle_q;

  // errors and their first cases
  logic [NUM_ERR-1:0] err_q;
  bfy_noc_check_info_t check_info_q;
  logic [NODE_INDEX_W-1:0] coll_node_q;
  logic [NOC_PORT_W-1:0] coll_port_q;

  // monitor results
  logic [NUM_FLOW_P-1:0][NOC_LAT_W-1:0] maxlat_q;
  logic [NUM_FLOW_P-1:0][NOC_VIOL_CNT_W-1:0] viol_cnt_q;
  logic [NUM_FLOW_P-1:0] viol_bits_q;
  logic irq_q;

  // response
  logic [APB_DATA_W-1:0] resp_rdata_q;
  logic resp_err_q;

  // decode
  logic [WORD_W-1:0] req_word;
  logic [REGION_W-1:0] req_array;
  logic [NODE_INDEX_W-1:0] table_node;
  logic [TABLE_WORD_INDEX_W-1:0] table_word;
  logic [FLOW_INDEX_W-1:0] flow;
  logic [WORD_W-1:0] viol_word;
  region_e region;
  logic region_read_only;
  logic region_stopped_only;

  // checks
  logic [APB_DATA_W-1:0] write_mask;
  logic [NOC_PEER_W:0] table_peer_count;
  logic table_peer_bad;
  logic stopped_idle;
  logic write_err;
  logic read_err;
  logic write_ok;
  logic [APB_DATA_W-1:0] read_data;
  viol_words_t viol_bits_padded;

  // write decode
  logic ctrl_write;
  logic run_write;
  logic stop_write;
  logic mon_clear;
  logic err_write;
  logic [NUM_ERR-1:0] err_set;
  logic [NUM_FLOW_P-1:0] viol_clear;

  // collision priority
  logic coll_any;
  logic [NODE_INDEX_W-1:0] coll_node;
  logic [NOC_PORT_W-1:0] coll_port;

  // decode the word address
  assign req_word = bridge_regs_req_addr[APB_ADDR_W-1:2];
  assign req_array = req_word[WORD_W-1:ARRAY_SHIFT];
  assign table_node = req_word[ARRAY_SHIFT-1:TABLE_WORD_INDEX_W];
  assign table_word = req_word[TABLE_WORD_INDEX_W-1:0];
  assign flow = req_word[FLOW_INDEX_W-1:0];
  assign viol_word = req_word - WORD_VIOL_BITS;

  // pick the register region
  always_comb begin
    region = REGION_NONE;
    if (req_word == WORD_ID) begin
      region = REGION_ID;
    end else if (req_word == WORD_CTRL) begin
      region = REGION_CTRL;
    end else if (req_word == WORD_STATUS) begin
      region = REGION_STATUS;
    end else if (req_word == WORD_ERR) begin
      region = REGION_ERR;
    end else if (req_word == WORD_CHECK_INFO) begin
      region = REGION_CHECK_INFO;
    end else if (req_word == WORD_COLL_INFO) begin
      region = REGION_COLL_INFO;
    end else if (req_word == WORD_PERIOD) begin
      region = REGION_PERIOD;
    end else if (req_word == WORD_CHAN_POS) begin
      region = REGION_CHAN_POS;
    end else if (viol_word < WORD_W'(VIOL_WORDS)) begin
      region = REGION_VIOL_BITS;
    end else if ((req_array == ARRAY_TABLE) && (32'(table_node) < NUM_NODE_P)) begin
      region = REGION_TABLE;
    end else if ((req_array == ARRAY_BOUND) && (32'(flow) < NUM_FLOW_P)) begin
      region = REGION_BOUND;
    end else if ((req_array == ARRAY_MAXLAT) && (32'(flow) < NUM_FLOW_P)) begin
      region = REGION_MAXLAT;
    end else if ((req_array == ARRAY_VIOL_CNT) && (32'(flow) < NUM_FLOW_P)) begin
      region = REGION_VIOL_CNT;
    end
  end

  assign region_read_only = (region == REGION_ID) || (region == REGION_STATUS) ||
      (region == REGION_CHECK_INFO) || (region == REGION_COLL_INFO) ||
      (region == REGION_MAXLAT) || (region == REGION_VIOL_CNT);
  assign region_stopped_only = (region == REGION_TABLE) || (region == REGION_PERIOD) ||
      (region == REGION_CHAN_POS);

  // STATUS.IDLE shows the conditions of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= mesh_regs_idle && !check_regs_busy;
    end
  end

  // Also ask for the conditions of this cycle. A write in the cycle right
  // after a stop or a start would otherwise pass on the stale STATUS.IDLE,
  // although the APB crossing never delivers two writes that close.
  assign stopped_idle = !run_q && idle_q && mesh_regs_idle && !check_regs_busy;

  // check the table entries against the peers of the node
  assign table_peer_count = PEER_COUNT[table_node];

  always_comb begin
    table_peer_bad = 1'b0;
    for (int unsigned j = 0; j < NOC_TABLE_ENTRIES_PER_WORD; j++) begin
      if (bridge_regs_req_wdata[NOC_ENTRY_W*j+NOC_PEER_W] &&
          ({1'b0, bridge_regs_req_wdata[NOC_ENTRY_W*j+:NOC_PEER_W]} >= table_peer_count)) begin
        table_peer_bad = 1'b1;
      end
    end
  end

  // select the writable bits of the addressed register
  always_comb begin
    write_mask = '0;
    case (region)
      REGION_CTRL: write_mask = CTRL_MASK;
      REGION_ERR: write_mask = ERR_MASK;
      REGION_PERIOD: write_mask = PERIOD_MASK;
      REGION_CHAN_POS: write_mask = CHAN_POS_MASK;
      REGION_VIOL_BITS: write_mask = VIOL_WRITE_MASK[viol_word[0]];
      REGION_TABLE: write_mask = ALL_ONES;
      REGION_BOUND: write_mask = BOUND_MASK;
      REGION_NONE, REGION_ID, REGION_STATUS, REGION_CHECK_INFO, REGION_COLL_INFO, REGION_MAXLAT,
      REGION_VIOL_CNT:
      write_mask = '0;
      default: write_mask = '0;
    endcase
  end

  // decide the outcome of the request
  always_comb begin
    write_err = 1'b0;
    if ((region == REGION_NONE) || region_read_only) begin
      write_err = 1'b1;
    end else if (bridge_regs_req_strb != 4'hF) begin
      write_err = 1'b1;
    end else if ((bridge_regs_req_wdata & ~write_mask) != '0) begin
      write_err = 1'b1;
    end else if (region_stopped_only && !stopped_idle) begin
      write_err = 1'b1;
    end else if ((region == REGION_CTRL) && bridge_regs_req_wdata[CTRL_RUN] && !run_q &&
                 !stopped_idle) begin
      write_err = 1'b1;
    end else if ((region == REGION_PERIOD) &&
                 ((bridge_regs_req_wdata < 32'd1) || (bridge_regs_req_wdata > NOC_SLOTS))) begin
      write_err = 1'b1;
    end else if ((region == REGION_CHAN_POS) && ((bridge_regs_req_wdata < NOC_CHAN_POS_MIN) ||
                                                  (bridge_regs_req_wdata > NOC_CHAN_POS_MAX))) begin
      write_err = 1'b1;
    end else if ((region == REGION_TABLE) && table_peer_bad) begin
      write_err = 1'b1;
    end
  end

  assign read_err   = (region == REGION_NONE);
  assign write_ok   = bridge_regs_req_valid && bridge_regs_req_write && !write_err;

  assign ctrl_write = write_ok && (region == REGION_CTRL);
  assign run_write  = ctrl_write && bridge_regs_req_wdata[CTRL_RUN] && !run_q;
  assign stop_write = ctrl_write && !bridge_regs_req_wdata[CTRL_RUN] && !start_wanted_q;
  assign mon_clear  = ctrl_write && bridge_regs_req_wdata[CTRL_MON_CLEAR];
  assign err_write  = write_ok && (region == REGION_ERR);

  // select read data
  always_comb begin
    read_data = '0;
    viol_bits_padded = '0;
    for (int unsigned f = 0; f < NUM_FLOW_P; f++) begin
      viol_bits_padded[f/APB_DATA_W][f%APB_DATA_W] = viol_bits_q[f];
    end
    case (region)
      REGION_ID: read_data = NOC_ID_VALUE;
      REGION_CTRL: begin
        read_data[CTRL_RUN] = run_q;
        read_data[CTRL_MON_EN] = mon_en_q;
        read_data[CTRL_IE_CHECK] = ie_check_q;
        read_data[CTRL_IE_COLL] = ie_coll_q;
        read_data[CTRL_IE_VIOL] = ie_viol_q;
      end
      REGION_STATUS: begin
        read_data[STATUS_RUNNING] = run_q;
        read_data[STATUS_IDLE] = idle_q;
        read_data[STATUS_CHECK_BUSY] = check_regs_busy;
      end
      REGION_ERR: read_data = APB_DATA_W'(err_q);
      REGION_CHECK_INFO: begin
        read_data[1:0] = check_info_q.kind;
        read_data[8+:NOC_SLOT_W] = check_info_q.slot;
        read_data[16+:NOC_NODE_W] = check_info_q.node;
        read_data[20+:NOC_PORT_W] = check_info_q.port;
        read_data[24+:NOC_CONN_W] = check_info_q.conn;
      end
      REGION_COLL_INFO: begin
        read_data[0+:NODE_INDEX_W] = coll_node_q;
        read_data[4+:NOC_PORT_W]   = coll_port_q;
      end
      REGION_PERIOD: read_data = APB_DATA_W'(period_q);
      REGION_CHAN_POS: read_data = APB_DATA_W'(chan_pos_q);
      REGION_VIOL_BITS: read_data = viol_bits_padded[viol_word[0]];
      REGION_TABLE: read_data = table_q[table_node][table_word];
      REGION_BOUND: read_data = APB_DATA_W'(bound_q[flow]);
      REGION_MAXLAT: read_data = APB_DATA_W'(maxlat_q[flow]);
      REGION_VIOL_CNT: read_data = APB_DATA_W'(viol_cnt_q[flow]);
      REGION_NONE: read_data = '0;
      default: read_data = '0;
    endcase
  end

  // answer every request in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_rdata_q <= '0;
      resp_err_q   <= 1'b0;
    end else if (bridge_regs_req_valid) begin
      resp_rdata_q <= bridge_regs_req_write ? '0 : read_data;
      resp_err_q   <= bridge_regs_req_write ? write_err : read_err;
    end
  end

  assign regs_bridge_resp_rdata = resp_rdata_q;
  assign regs_bridge_resp_err   = resp_err_q;

  // write the schedule, only while stopped and idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q    <= node_words_t'(TABLE_RESET);
      period_q   <= PERIOD_RESET;
      chan_pos_q <= NOC_CHAN_POS_W'(NOC_CHAN_POS_RESET);
    end else if (write_ok) begin
      if (region == REGION_TABLE) begin
        table_q[table_node][table_word] <= bridge_regs_req_wdata;
      end
      if (region == REGION_PERIOD) begin
        period_q <= bridge_regs_req_wdata[NOC_PERIOD_W-1:0];
      end
      if (region == REGION_CHAN_POS) begin
        chan_pos_q <= bridge_regs_req_wdata[NOC_CHAN_POS_W-1:0];
      end
    end
  end

  // write the flow bounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= BOUND_RESET;
    end else if (write_ok && (region == REGION_BOUND)) begin
      bound_q[flow] <= bridge_regs_req_wdata[NOC_LAT_W-1:0];
    end
  end

  // write the control fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_en_q   <= 1'b1;
      ie_check_q <= 1'b0;
      ie_coll_q  <= 1'b0;
      ie_viol_q  <= 1'b0;
    end else if (ctrl_write) begin
      mon_en_q   <= bridge_regs_req_wdata[CTRL_MON_EN];
      ie_check_q <= bridge_regs_req_wdata[CTRL_IE_CHECK];
      ie_coll_q  <= bridge_regs_req_wdata[CTRL_IE_COLL];
      ie_viol_q  <= bridge_regs_req_wdata[CTRL_IE_VIOL];
    end
  end

  // Start the checker in the cycle of the accepted write, so that it is busy
  // from the next cycle. A pass sets RUN and sends the start pulse. A RUN 0
  // write during the walk, its last cycle included, changes only the other
  // fields and leaves the start wanted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b1;
      start_wanted_q <= 1'b0;
      noc_start_q    <= 1'b0;
    end else begin
      if (stop_write || (check_regs_done && check_regs_pass && start_wanted_q)) begin
        run_q <= !stop_write;
      end
      if (run_write || stop_write || check_regs_done) begin
        start_wanted_q <= run_write;
      end
      noc_start_q <= check_regs_done && check_regs_pass && start_wanted_q && !stop_write;
    end
  end

  assign regs_check_start = run_write;
  assign regs_noc_start   = noc_start_q;

  // find the first collision, lowest node first
  always_comb begin
    coll_any  = 1'b0;
    coll_node = '0;
    coll_port = '0;
    for (int unsigned n = NUM_NODE_P; n > 0; n--) begin
      if (router_regs_coll[n-1]) begin
        coll_any  = 1'b1;
        coll_node = NODE_INDEX_W'(n - 1);
        coll_port = router_regs_coll_port[n-1];
      end
    end
  end

  // collect sticky errors, a set wins over a clear
  always_comb begin
    err_set = '0;
    err_set[ERR_CHECK] = check_regs_done && !check_regs_pass;
    err_set[ERR_COLL] = coll_any;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if ((err_set != '0) || err_write) begin
      err_q <= (err_write ? err_q & ~bridge_regs_req_wdata[NUM_ERR-1:0] : err_q) | err_set;
    end
  end

  // hold the first refused case until the next start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_info_q <= '0;
    end else if (run_write || (check_regs_done && !check_regs_pass)) begin
      check_info_q <= run_write ? '0 : check_regs_info;
    end
  end

  // A collision in the cycle that clears ERR.COLL is the first one after
  // the clear, so it is recorded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coll_node_q <= '0;
      coll_port_q <= '0;
    end else if (coll_any && (!err_q[ERR_COLL] || (err_write && bridge_regs_req_wdata[ERR_COLL])))
    begin
      coll_node_q <= coll_node;
      coll_port_q <= coll_port;
    end
  end

  // pick the violation bits cleared by a write of one
  always_comb begin
    // Only the flows that exist are read back.
    /* verilator lint_off UNUSEDSIGNAL */
    viol_words_t clear_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    clear_padded = '0;
    if (write_ok && (region == REGION_VIOL_BITS)) begin
      clear_padded[viol_word[0]] = bridge_regs_req_wdata;
    end
    viol_clear = NUM_FLOW_P'(clear_padded);
  end

  // Update the monitor results of every flow. MON_CLEAR acts before the
  // events of its own cycle, so an event that reaches the register file
  // together with the clear is kept.
  for (genvar f = 0; f < NUM_FLOW_P; f++) begin : g_flow
    logic [NOC_LAT_W-1:0] maxlat_base;
    logic [NOC_VIOL_CNT_W-1:0] viol_cnt_base;
    logic [NOC_VIOL_CNT_W:0] viol_cnt_sum;
    logic viol_event;

    assign maxlat_base = mon_clear ? '0 : maxlat_q[f];
    assign viol_cnt_base = mon_clear ? '0 : viol_cnt_q[f];
    assign viol_cnt_sum = {1'b0, viol_cnt_base} + (NOC_VIOL_CNT_W + 1)'(ni_regs_viol_inc[f]);
    assign viol_event = (ni_regs_viol_inc[f] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        maxlat_q[f] <= '0;
      end else if (mon_clear || (ni_regs_lat_valid[f] && (ni_regs_latency[f] > maxlat_q[f]))) begin
        maxlat_q[f] <= (ni_regs_lat_valid[f] && (ni_regs_latency[f] > maxlat_base)) ?
            ni_regs_latency[f] : maxlat_base;
      end
    end

    // saturate at the counter width
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        viol_cnt_q[f] <= '0;
      end else if (mon_clear || viol_event) begin
        viol_cnt_q[f] <= viol_cnt_sum[NOC_VIOL_CNT_W] ? '1 : viol_cnt_sum[NOC_VIOL_CNT_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        viol_bits_q[f] <= 1'b0;
      end else if (mon_clear || viol_clear[f] || viol_event) begin
        viol_bits_q[f] <= viol_event || (viol_bits_q[f] && !mon_clear && !viol_clear[f]);
      end
    end
  end

  // raise the interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (ie_check_q && err_q[ERR_CHECK]) || (ie_coll_q && err_q[ERR_COLL]) ||
          (ie_viol_q && (viol_bits_q != '0));
    end
  end

  assign irq = irq_q;

  // drive configuration
  assign regs_noc_table = node_tables_t'(table_q);
  assign regs_noc_period = period_q;
  assign regs_noc_chan_pos = chan_pos_q;
  assign regs_noc_run = run_q;
  assign regs_noc_mon_en = mon_en_q;
  assign regs_noc_bound = bound_q;

endmodule
