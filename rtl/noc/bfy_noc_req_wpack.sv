// Requestor NI write data steering and packing

module bfy_noc_req_wpack
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NUM_CH,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // accepted AW, in order
    input  logic                              ni_wpack_aw_take,
    output logic                              wpack_ni_aw_ready,
    input  logic             [    CONN_W-1:0] ni_wpack_aw_chan,
    // W beats from the AXI slave
    input  logic                              req_wpack_valid,
    output logic                              wpack_req_ready,
    input  logic             [NOC_DATA_W-1:0] req_wpack_data,
    input  logic             [NOC_STRB_W-1:0] req_wpack_strb,
    input  logic                              req_wpack_last,
    input  logic                              ni_wpack_open,
    // an accepted AW still waits for W beats
    output logic                              wpack_ni_pending,
    // source queue heads, by channel
    output logic             [    CONN_P-1:0] wpack_inj_head_valid,
    output bfy_noc_payload_t [    CONN_P-1:0] wpack_inj_head_payload,
    input  logic             [    CONN_P-1:0] inj_wpack_head_pop,
    output logic                              wpack_ni_idle
);

  localparam int unsigned ROUTE_DEPTH = NOC_WR_OUTSTANDING;
  localparam int unsigned ROUTE_COUNT_W = $clog2(ROUTE_DEPTH + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(NOC_SRC_DEPTH + 1);
  localparam int unsigned HELD_BEATS = NOC_FLIT_BEATS - 1;

  logic [CONN_W-1:0] route_head;
  logic route_valid;
  logic route_pop;
  logic [ROUTE_COUNT_W-1:0] route_count;

  bfy_noc_wbeat_t beat_in;
  bfy_noc_wdata_t flit;
  logic burst_end;
  logic flit_end;
  logic take;
  logic [CONN_P-1:0] queue_ready;
  logic [CONN_P-1:0] queue_empty;

  bfy_noc_wbeat_t [HELD_BEATS-1:0] held_q;
  logic [NOC_BEAT_CNT_W-1:0] held_count_q;

  // channels in AW order
  bfy_fifo #(
      .WIDTH(CONN_W),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ni_wpack_aw_take),
      .wr_ready(wpack_ni_aw_ready),
      .wr_data (ni_wpack_aw_chan),
      .rd_valid(route_valid),
      .rd_ready(route_pop),
      .rd_data (route_head),
      .count   (route_count)
  );

  assign burst_end = req_wpack_last;
  assign flit_end = burst_end || (held_count_q == NOC_BEAT_CNT_W'(HELD_BEATS));

  assign wpack_req_ready = ni_wpack_open && route_valid && (!flit_end || queue_ready[route_head]);
  assign take = req_wpack_valid && wpack_req_ready;
  assign route_pop = take && burst_end;
  assign wpack_ni_pending = route_valid;

  // build the closing flit
  assign beat_in.data = req_wpack_data;
  assign beat_in.strb = req_wpack_strb;

  always_comb begin
    for (int unsigned beat = 0; beat < NOC_FLIT_BEATS; beat++) begin
      if (NOC_BEAT_CNT_W'(beat) == held_count_q) begin
        flit.beat[beat] = beat_in;
      end else if (beat < HELD_BEATS && NOC_BEAT_CNT_W'(beat) < held_count_q) begin
        flit.beat[beat] = held_q[beat];
      end else begin
        flit.beat[beat] = '0;
      end
    end
    flit.count = held_count_q;
    flit.last  = burst_end;
  end

  // hold beats until the flit closes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else if (take) begin
      held_count_q <= flit_end ? '0 : held_count_q + 1'b1;
    end
  end

  for (genvar beat = 0; beat < HELD_BEATS; beat++) begin : g_held
    localparam logic [NOC_BEAT_CNT_W-1:0] BEAT_VALUE = NOC_BEAT_CNT_W'(beat);

    always_ff @(posedge clk) begin
      if (take && !flit_end && (held_count_q == BEAT_VALUE)) begin
        held_q[beat] <= beat_in;
      end
    end
  end

  // source queues, by channel
  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_queue
    localparam logic [CONN_W-1:0] CONN_VALUE = CONN_W'(conn);
    logic [$bits(bfy_noc_wdata_t)-1:0] head;
    logic [QUEUE_COUNT_W-1:0] count;

    bfy_fifo #(
        .WIDTH($bits(bfy_noc_wdata_t)),
        .DEPTH(NOC_SRC_DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(take && flit_end && (route_head == CONN_VALUE)),
        .wr_ready(queue_ready[conn]),
        .wr_data (flit),
        .rd_valid(wpack_inj_head_valid[conn]),
        .rd_ready(inj_wpack_head_pop[conn]),
        .rd_data (head),
        .count   (count)
    );

    assign wpack_inj_head_payload[conn] = head;
    assign queue_empty[conn] = (count == '0);
  end

  assign wpack_ni_idle = (route_count == '0) && (held_count_q == '0) && (&queue_empty);

endmodule
