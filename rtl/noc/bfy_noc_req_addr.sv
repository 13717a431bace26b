// Requestor NI address channel

module bfy_noc_req_addr
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P        = NOC_NUM_CH,
    parameter  int unsigned OUTSTANDING_P = NOC_RD_OUTSTANDING,
    localparam int unsigned CONN_W        = (CONN_P > 1) ? $clog2(CONN_P) : 1,
    localparam int unsigned COUNT_W       = $clog2(OUTSTANDING_P + 1),
    localparam int unsigned NUM_ID        = 2 ** NOC_ID_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // request from the AXI slave
    input  logic                                  req_addr_valid,
    output logic                                  addr_req_ready,
    input  logic             [      NOC_ID_W-1:0] req_addr_id,
    input  logic             [    NOC_ADDR_W-1:0] req_addr_addr,
    input  logic             [     NOC_LEN_W-1:0] req_addr_len,
    input  logic             [    NOC_SIZE_W-1:0] req_addr_size,
    input  logic             [   NOC_BURST_W-1:0] req_addr_burst,
    input  logic                                  req_addr_lock,
    input  logic             [   NOC_CACHE_W-1:0] req_addr_cache,
    input  logic             [    NOC_PROT_W-1:0] req_addr_prot,
    input  logic             [     NOC_QOS_W-1:0] req_addr_qos,
    // acceptance
    input  logic             [NOC_CHAN_POS_W-1:0] regs_addr_chan_pos,
    input  logic                                  ni_addr_open,
    output logic                                  addr_ni_take,
    output logic             [        CONN_W-1:0] addr_ni_take_chan,
    // burst handed back to the master (last R beat or B)
    input  logic                                  ni_addr_done_valid,
    input  logic             [      NOC_ID_W-1:0] ni_addr_done_id,
    // source queue heads, by channel
    output logic             [        CONN_P-1:0] addr_inj_head_valid,
    output bfy_noc_payload_t [        CONN_P-1:0] addr_inj_head_payload,
    input  logic             [        CONN_P-1:0] inj_addr_head_pop,
    // nothing outstanding and every queue empty
    output logic                                  addr_ni_idle
);

  localparam int unsigned ENTRY_W = $bits(bfy_noc_addr_t);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NOC_SRC_DEPTH + 1);

  // A mesh of fewer than four columns uses only the low channel bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOC_CH_W-1:0] chan_field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CONN_W-1:0] chan;
  logic [NOC_CTRL_ADDR_W-1:0] ctrl_addr;
  bfy_noc_addr_t entry;
  logic [CONN_P-1:0] queue_ready;
  logic [CONN_P-1:0] queue_empty;
  logic id_ok;
  logic limit_ok;

  logic [COUNT_W-1:0] total_q;
  logic [NUM_ID-1:0][COUNT_W-1:0] id_count_q;
  logic [NUM_ID-1:0][CONN_W-1:0] id_chan_q;

  // Decode the channel bits and close the gap with a per-bit select on the
  // position, because a barrel shifter on the acceptance path is slower.
  always_comb begin
    chan_field = '0;
    for (int unsigned bit_idx = 0; bit_idx < NOC_ADDR_W - 1; bit_idx++) begin
      if (NOC_CHAN_POS_W'(bit_idx) == regs_addr_chan_pos) begin
        chan_field = req_addr_addr[bit_idx+:NOC_CH_W];
      end
    end
    for (int unsigned bit_idx = 0; bit_idx < NOC_CTRL_ADDR_W; bit_idx++) begin
      ctrl_addr[bit_idx] = (NOC_CHAN_POS_W'(bit_idx) < regs_addr_chan_pos) ?
          req_addr_addr[bit_idx] : req_addr_addr[bit_idx+NOC_CH_W];
    end
  end

  // A mesh with fewer than four columns uses the low channel bits only.
  assign chan = chan_field[CONN_W-1:0];

  always_comb begin
    entry = '0;
    entry.addr = ctrl_addr;
    entry.id = req_addr_id;
    entry.len = req_addr_len;
    entry.size = req_addr_size;
    entry.burst = req_addr_burst;
    entry.lock = req_addr_lock;
    entry.cache = req_addr_cache;
    entry.prot = req_addr_prot;
    entry.qos = req_addr_qos;
  end

  // same-ID rule and outstanding limit
  assign id_ok = (id_count_q[req_addr_id] == '0) || (id_chan_q[req_addr_id] == chan);
  assign limit_ok = (total_q != COUNT_W'(OUTSTANDING_P));

  assign addr_req_ready = ni_addr_open && limit_ok && id_ok && queue_ready[chan];
  assign addr_ni_take = req_addr_valid && addr_req_ready;
  assign addr_ni_take_chan = chan;

  // count outstanding bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (addr_ni_take != ni_addr_done_valid) begin
      total_q <= addr_ni_take ? total_q + 1'b1 : total_q - 1'b1;
    end
  end

  // per-ID count and channel
  for (genvar id = 0; id < NUM_ID; id++) begin : g_id
    localparam logic [NOC_ID_W-1:0] ID_VALUE = NOC_ID_W'(id);
    logic inc;
    logic dec;

    assign inc = addr_ni_take && (req_addr_id == ID_VALUE);
    assign dec = ni_addr_done_valid && (ni_addr_done_id == ID_VALUE);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_count_q[id] <= '0;
        id_chan_q[id]  <= '0;
      end else begin
        if (inc != dec) begin
          id_count_q[id] <= inc ? id_count_q[id] + 1'b1 : id_count_q[id] - 1'b1;
        end
        if (inc) begin
          id_chan_q[id] <= chan;
        end
      end
    end
  end

  // source queues, by channel
  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_queue
    localparam logic [CONN_W-1:0] CONN_VALUE = CONN_W'(conn);
    logic [ENTRY_W-1:0] head;
    logic [QUEUE_COUNT_W-1:0] count;

    bfy_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(NOC_SRC_DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(addr_ni_take && (chan == CONN_VALUE)),
        .wr_ready(queue_ready[conn]),
        .wr_data (entry),
        .rd_valid(addr_inj_head_valid[conn]),
        .rd_ready(inj_addr_head_pop[conn]),
        .rd_data (head),
        .count   (count)
    );

    assign addr_inj_head_payload[conn] = payload_of_addr(head);
    assign queue_empty[conn] = (count == '0);
  end

  assign addr_ni_idle = (total_q == '0) && (&queue_empty);

endmodule
