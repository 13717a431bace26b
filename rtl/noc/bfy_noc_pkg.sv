// Butterfly NoC shared definitions

package bfy_noc_pkg;

  // mesh of the reset node map
  localparam int unsigned NOC_NX = 4;
  localparam int unsigned NOC_NY = 3;
  localparam int unsigned NOC_XY_W = 2;
  localparam int unsigned NOC_NODE_W = 4;
  localparam int unsigned NOC_NUM_NODE = NOC_NX * NOC_NY;

  // Requestor NIs sit on every row but the memory row, memory NIs on the
  // memory row, one channel per column.
  localparam int unsigned NOC_NUM_REQ = NOC_NX * (NOC_NY - 1);
  localparam int unsigned NOC_NUM_CH = NOC_NX;
  localparam int unsigned NOC_NUM_CONN = NOC_NUM_REQ * NOC_NUM_CH;
  localparam int unsigned NOC_NUM_FLOW = 2 * NOC_NUM_CONN;
  localparam int unsigned NOC_NUM_MST = NOC_NUM_CONN;
  localparam int unsigned NOC_REQ_W = 3;
  localparam int unsigned NOC_CH_W = 2;
  localparam int unsigned NOC_CONN_W = NOC_REQ_W + NOC_CH_W;
  localparam int unsigned NOC_FLOW_W = NOC_CONN_W + 1;

  // slot tables
  localparam int unsigned NOC_SLOTS = 32;
  localparam int unsigned NOC_SLOT_W = 5;
  localparam int unsigned NOC_PERIOD_W = 6;
  localparam int unsigned NOC_PEER_W = 3;

  // one table entry names a channel at a requestor NI, a requestor at a memory NI
  typedef struct packed {
    logic                  valid;
    logic [NOC_PEER_W-1:0] peer;
  } bfy_noc_entry_t;

  localparam int unsigned NOC_ENTRY_W = $bits(bfy_noc_entry_t);

  typedef bfy_noc_entry_t [NOC_SLOTS-1:0] bfy_noc_table_t;

  // AXI4 at the requestor ports and toward the controllers
  localparam int unsigned NOC_ID_W = 6;
  localparam int unsigned NOC_CTRL_ADDR_W = 33;
  localparam int unsigned NOC_ADDR_W = NOC_CTRL_ADDR_W + NOC_CH_W;
  localparam int unsigned NOC_DATA_W = 128;
  localparam int unsigned NOC_STRB_W = NOC_DATA_W / 8;
  localparam int unsigned NOC_LEN_W = 8;
  localparam int unsigned NOC_SIZE_W = 3;
  localparam int unsigned NOC_BURST_W = 2;
  localparam int unsigned NOC_RESP_W = 2;
  localparam int unsigned NOC_CACHE_W = 4;
  localparam int unsigned NOC_PROT_W = 3;
  localparam int unsigned NOC_QOS_W = 4;

  // channel bit position, the lower of the two channel bits
  localparam int unsigned NOC_CHAN_POS_W = 6;
  localparam int unsigned NOC_CHAN_POS_MIN = 12;
  localparam int unsigned NOC_CHAN_POS_MAX = NOC_ADDR_W - NOC_CH_W;
  localparam int unsigned NOC_CHAN_POS_RESET = 12;

  // outstanding bursts per requestor NI over all channels
  localparam int unsigned NOC_RD_OUTSTANDING = 16;
  localparam int unsigned NOC_WR_OUTSTANDING = 16;

  // router ports, the lowest input wins a collision
  typedef enum logic [2:0] {
    PORT_LOCAL = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_WEST  = 3'd2,
    PORT_SOUTH = 3'd3,
    PORT_NORTH = 3'd4
  } bfy_noc_port_e;

  localparam int unsigned NOC_NUM_PORT = 5;
  localparam int unsigned NOC_PORT_W = 3;

  // flit kinds
  typedef enum logic [2:0] {
    KIND_CREDIT = 3'd0,
    KIND_AR     = 3'd1,
    KIND_AW     = 3'd2,
    KIND_W      = 3'd3,
    KIND_R      = 3'd4,
    KIND_B      = 3'd5
  } bfy_noc_kind_e;

  // sub-channels of a request flow and of a response flow
  localparam int unsigned NOC_REQ_SUBS = 3;
  localparam int unsigned NOC_RSP_SUBS = 2;
  localparam int unsigned NOC_MAX_SUBS = 3;
  localparam int unsigned SUB_AR = 0;
  localparam int unsigned SUB_AW = 1;
  localparam int unsigned SUB_W = 2;
  localparam int unsigned SUB_R = 0;
  localparam int unsigned SUB_B = 1;

  // destination buffer depth in flits, the credits of each sub-channel
  localparam int unsigned NOC_DST_DEPTH = 4;
  localparam int unsigned NOC_CREDIT_W = 3;

  // source queue depth in flits per connection and sub-channel
  localparam int unsigned NOC_SRC_DEPTH = 2;

  // beats per W or R flit
  localparam int unsigned NOC_FLIT_BEATS = 4;
  localparam int unsigned NOC_BEAT_CNT_W = 2;

  // AR or AW payload, the address as the controller sees it
  typedef struct packed {
    logic [NOC_CTRL_ADDR_W-1:0] addr;
    logic [NOC_ID_W-1:0]        id;
    logic [NOC_LEN_W-1:0]       len;
    logic [NOC_SIZE_W-1:0]      size;
    logic [NOC_BURST_W-1:0]     burst;
    logic                       lock;
    logic [NOC_CACHE_W-1:0]     cache;
    logic [NOC_PROT_W-1:0]      prot;
    logic [NOC_QOS_W-1:0]       qos;
  } bfy_noc_addr_t;

  typedef struct packed {
    logic [NOC_DATA_W-1:0] data;
    logic [NOC_STRB_W-1:0] strb;
  } bfy_noc_wbeat_t;

  typedef struct packed {
    logic [NOC_DATA_W-1:0] data;
    logic [NOC_RESP_W-1:0] resp;
  } bfy_noc_rbeat_t;

  // W beats of one burst, beat 0 first, count holds beats less one
  typedef struct packed {
    bfy_noc_wbeat_t [NOC_FLIT_BEATS-1:0] beat;
    logic [NOC_BEAT_CNT_W-1:0]           count;
    logic                                last;
  } bfy_noc_wdata_t;

  // R beats of one burst, beat 0 first, count holds beats less one
  typedef struct packed {
    bfy_noc_rbeat_t [NOC_FLIT_BEATS-1:0] beat;
    logic [NOC_ID_W-1:0]                 id;
    logic [NOC_BEAT_CNT_W-1:0]           count;
    logic                                last;
  } bfy_noc_rdata_t;

  typedef struct packed {
    logic [NOC_ID_W-1:0]   id;
    logic [NOC_RESP_W-1:0] resp;
  } bfy_noc_bresp_t;

  localparam int unsigned NOC_PAYLOAD_W = $bits(bfy_noc_wdata_t);

  typedef logic [NOC_PAYLOAD_W-1:0] bfy_noc_payload_t;

  // credits returned for the other flow of the connection, indexed by sub-channel
  typedef logic [NOC_MAX_SUBS-1:0][NOC_CREDIT_W-1:0] bfy_noc_credits_t;

  // one flit, a whole packet
  typedef struct packed {
    logic                  valid;
    bfy_noc_kind_e         kind;
    logic [NOC_XY_W-1:0]   dst_x;
    logic [NOC_XY_W-1:0]   dst_y;
    logic [NOC_NODE_W-1:0] src;
    bfy_noc_credits_t      credits;
    bfy_noc_payload_t      payload;
  } bfy_noc_flit_t;

  localparam int unsigned NOC_FLIT_W = $bits(bfy_noc_flit_t);

  // widen a payload of one kind to the flit's payload field
  function automatic bfy_noc_payload_t payload_of_addr(input bfy_noc_addr_t addr);
    return NOC_PAYLOAD_W'(addr);
  endfunction

  function automatic bfy_noc_payload_t payload_of_rdata(input bfy_noc_rdata_t rdata);
    return NOC_PAYLOAD_W'(rdata);
  endfunction

  function automatic bfy_noc_payload_t payload_of_bresp(input bfy_noc_bresp_t bresp);
    return NOC_PAYLOAD_W'(bresp);
  endfunction

  function automatic bfy_noc_addr_t addr_of_payload(input bfy_noc_payload_t payload);
    return payload[$bits(bfy_noc_addr_t)-1:0];
  endfunction

  function automatic bfy_noc_rdata_t rdata_of_payload(input bfy_noc_payload_t payload);
    return payload[$bits(bfy_noc_rdata_t)-1:0];
  endfunction

  function automatic bfy_noc_bresp_t bresp_of_payload(input bfy_noc_payload_t payload);
    return payload[$bits(bfy_noc_bresp_t)-1:0];
  endfunction

  // node map: node = y * nx + x, memory row ny / 2
  function automatic int unsigned mem_row(input int unsigned ny);
    return ny / 2;
  endfunction

  function automatic int unsigned node_index(input int unsigned x, input int unsigned y,
                                             input int unsigned nx);
    return y * nx + x;
  endfunction

  function automatic logic node_is_mem(input int unsigned node, input int unsigned nx,
                                       input int unsigned ny);
    return (node / nx) == mem_row(ny);
  endfunction

  // requestor index of a requestor node, channel index of a memory node
  function automatic int unsigned node_unit(input int unsigned node, input int unsigned nx,
                                            input int unsigned ny);
    int unsigned row;
    row = node / nx;
    if (row == mem_row(ny)) begin
      return node % nx;
    end
    return ((row < mem_row(ny)) ? row : row - 1) * nx + (node % nx);
  endfunction

  function automatic int unsigned req_node(input int unsigned req, input int unsigned nx,
                                           input int unsigned ny);
    int unsigned row;
    row = req / nx;
    return ((row < mem_row(ny)) ? row : row + 1) * nx + (req % nx);
  endfunction

  function automatic int unsigned mem_node(input int unsigned ch, input int unsigned nx,
                                           input int unsigned ny);
    return mem_row(ny) * nx + ch;
  endfunction

  // connection, flow and master port numbering
  function automatic int unsigned conn_index(input int unsigned req, input int unsigned ch,
                                             input int unsigned num_ch);
    return req * num_ch + ch;
  endfunction

  function automatic int unsigned flow_index(input int unsigned conn, input logic response,
                                             input int unsigned num_conn);
    return response ? num_conn + conn : conn;
  endfunction

  function automatic int unsigned mst_index(input int unsigned req, input int unsigned ch,
                                            input int unsigned num_req);
    return ch * num_req + req;
  endfunction

  // links between two nodes on the XY path, and the path delay from the slot
  // to the destination buffer
  function automatic int unsigned hop_count(input int unsigned src, input int unsigned dst,
                                            input int unsigned nx);
    int unsigned dx;
    int unsigned dy;
    dx = (src % nx > dst % nx) ? src % nx - dst % nx : dst % nx - src % nx;
    dy = (src / nx > dst / nx) ? src / nx - dst / nx : dst / nx - src / nx;
    return dx + dy;
  endfunction

  localparam int unsigned NOC_ROUTE_LEAD = 1;
  localparam int unsigned NOC_EJECT_DELAY = 1;

  function automatic int unsigned path_delay(input int unsigned src, input int unsigned dst,
                                             input int unsigned nx);
    return hop_count(src, dst, nx) + NOC_ROUTE_LEAD + NOC_EJECT_DELAY;
  endfunction

  // XY routing at router (x, y)
  function automatic bfy_noc_port_e route_port(input logic [NOC_XY_W-1:0] x,
                                               input logic [NOC_XY_W-1:0] y,
                                               input logic [NOC_XY_W-1:0] dst_x,
                                               input logic [NOC_XY_W-1:0] dst_y);
    if (dst_x > x) begin
      return PORT_EAST;
    end
    if (dst_x < x) begin
      return PORT_WEST;
    end
    if (dst_y > y) begin
      return PORT_SOUTH;
    end
    if (dst_y < y) begin
      return PORT_NORTH;
    end
    return PORT_LOCAL;
  endfunction

  // start pulse stages from the register file to every slot counter
  localparam int unsigned NOC_START_STAGES = 2;

  // flow latency and monitor
  localparam int unsigned NOC_LAT_W = 12;
  localparam int unsigned NOC_VIOL_CNT_W = 16;

  // monitor events of one inject unit in one cycle
  typedef struct packed {
    logic                  lat_valid;
    logic [NOC_PEER_W-1:0] lat_peer;
    logic [NOC_LAT_W-1:0]  latency;
  } bfy_noc_lat_t;

  // schedule checker result
  typedef enum logic [1:0] {
    CHECK_NONE       = 2'd0,
    CHECK_COLLISION  = 2'd1,
    CHECK_NO_REQUEST = 2'd2,
    CHECK_NO_RESPONSE = 2'd3
  } bfy_noc_check_e;

  typedef struct packed {
    bfy_noc_check_e        kind;
    logic [NOC_SLOT_W-1:0] slot;
    logic [NOC_NODE_W-1:0] node;
    logic [NOC_PORT_W-1:0] port;
    logic [NOC_CONN_W-1:0] conn;
  } bfy_noc_check_info_t;

  // register map, byte offsets
  localparam int unsigned NOC_REG_ID = 'h000;
  localparam int unsigned NOC_REG_CTRL = 'h004;
  localparam int unsigned NOC_REG_STATUS = 'h008;
  localparam int unsigned NOC_REG_ERR = 'h00C;
  localparam int unsigned NOC_REG_CHECK_INFO = 'h010;
  localparam int unsigned NOC_REG_COLL_INFO = 'h014;
  localparam int unsigned NOC_REG_PERIOD = 'h018;
  localparam int unsigned NOC_REG_CHAN_POS = 'h01C;
  localparam int unsigned NOC_REG_VIOL_BITS = 'h020;
  localparam int unsigned NOC_REG_TABLE = 'h100;
  localparam int unsigned NOC_REG_BOUND = 'h200;
  localparam int unsigned NOC_REG_MAXLAT = 'h300;
  localparam int unsigned NOC_REG_VIOL_CNT = 'h400;

  localparam logic [31:0] NOC_ID_VALUE = 32'h4E4F_4301;
  localparam int unsigned NOC_TABLE_ENTRIES_PER_WORD = 8;
  localparam int unsigned NOC_TABLE_WORDS = NOC_SLOTS / NOC_TABLE_ENTRIES_PER_WORD;

  // CTRL bits
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_MON_EN = 1;
  localparam int unsigned CTRL_MON_CLEAR = 2;
  localparam int unsigned CTRL_IE_CHECK = 8;
  localparam int unsigned CTRL_IE_COLL = 9;
  localparam int unsigned CTRL_IE_VIOL = 10;

  // STATUS bits
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_IDLE = 1;
  localparam int unsigned STATUS_CHECK_BUSY = 2;

  // ERR bits, write one to clear
  localparam int unsigned ERR_CHECK = 0;
  localparam int unsigned ERR_COLL = 1;

  // reset schedule, period and flow bounds
  // BEGIN GENERATED by scripts/noc_schedule.py, do not edit
  localparam logic [NOC_PERIOD_W-1:0] NOC_PERIOD_RESET = 6'd32;

  // slot j of node n in bits [4j+3:4j] of entry n, valid and peer
  localparam bfy_noc_table_t [NOC_NUM_NODE-1:0] NOC_TABLE_RESET = '{
      11: bfy_noc_table_t'(128'hb0900000_a80b9000_000a8b09_000000a8),
      10: bfy_noc_table_t'(128'hb0008a00_090b008a_00009b00_08a00009),
      9: bfy_noc_table_t'(128'h8a000b00_098a0000_b00098a0_000b0009),
      8: bfy_noc_table_t'(128'ha8000b90_00a80000_b9000a80_000b9000),
      7: bfy_noc_table_t'(128'he09fc08a_d0be09fc_8a0d0be9_fc08a0db),
      6: bfy_noc_table_t'(128'h9adfbe80_c009adfb_e80c09ad_f0be80c0),
      5: bfy_noc_table_t'(128'h80de0a9b_fc800dea_9bf0c80d_e0a9bfc0),
      4: bfy_noc_table_t'(128'h0baed080_9cfbae0d_0809cfba_e0d809cf),
      3: bfy_noc_table_t'(128'ha0000908_b0a00000_908b0a00_009008b0),
      2: bfy_noc_table_t'(128'h0a00090b_0080a000_90b080a0_0090b008),
      1: bfy_noc_table_t'(128'h0000809a_0b000008_09a0b000_00809a0b),
      0: bfy_noc_table_t'(128'h80900a0b_0080900a_00b00809_00a00b00)
  };

  // bound of every flow in cycles, request flows first
  localparam logic [NOC_NUM_FLOW-1:0][NOC_LAT_W-1:0] NOC_BOUND_RESET = '{
      63: 12'd25,
      62: 12'd26,
      61: 12'd27,
      60: 12'd28,
      59: 12'd26,
      58: 12'd25,
      57: 12'd26,
      56: 12'd27,
      55: 12'd27,
      54: 12'd26,
      53: 12'd25,
      52: 12'd26,
      51: 12'd28,
      50: 12'd27,
      49: 12'd26,
      48: 12'd25,
      47: 12'd25,
      46: 12'd26,
      45: 12'd27,
      44: 12'd28,
      43: 12'd26,
      42: 12'd25,
      41: 12'd26,
      40: 12'd27,
      39: 12'd27,
      38: 12'd26,
      37: 12'd25,
      36: 12'd26,
      35: 12'd28,
      34: 12'd27,
      33: 12'd26,
      32: 12'd25,
      31: 12'd35,
      30: 12'd36,
      29: 12'd37,
      28: 12'd38,
      27: 12'd36,
      26: 12'd35,
      25: 12'd36,
      24: 12'd37,
      23: 12'd37,
      22: 12'd36,
      21: 12'd35,
      20: 12'd36,
      19: 12'd38,
      18: 12'd37,
      17: 12'd36,
      16: 12'd35,
      15: 12'd35,
      14: 12'd36,
      13: 12'd37,
      12: 12'd38,
      11: 12'd36,
      10: 12'd35,
      9: 12'd36,
      8: 12'd37,
      7: 12'd37,
      6: 12'd36,
      5: 12'd35,
      4: 12'd36,
      3: 12'd38,
      2: 12'd37,
      1: 12'd36,
      0: 12'd35
  };
  // END GENERATED

endpackage
