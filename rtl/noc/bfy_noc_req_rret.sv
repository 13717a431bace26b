// Requestor NI read data return

// Credits keep every write within its buffer, so only the checker reads
// the buffers' ready.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on

module bfy_noc_req_rret
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NUM_CH,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // R flit from the eject unit
    input  logic                            ej_rret_write_valid,
    input  logic           [    CONN_W-1:0] ej_rret_write_chan,
    input  bfy_noc_rdata_t                  ej_rret_write_flit,
    // AXI R channel
    output logic                            rret_req_valid,
    input  logic                            req_rret_ready,
    output logic           [  NOC_ID_W-1:0] rret_req_id,
    output logic           [NOC_DATA_W-1:0] rret_req_data,
    output logic           [NOC_RESP_W-1:0] rret_req_resp,
    output logic                            rret_req_last,
    // buffer entries freed, by channel
    output logic           [    CONN_P-1:0] rret_inj_free,
    // last beat of a burst handed over
    output logic                            rret_ni_done_valid,
    output logic           [  NOC_ID_W-1:0] rret_ni_done_id,
    output logic                            rret_ni_idle
);

  localparam int unsigned BUF_COUNT_W = $clog2(NOC_DST_DEPTH + 1);

  logic [CONN_P-1:0] buf_valid;
  logic [CONN_P-1:0] buf_empty;
  bfy_noc_rdata_t [CONN_P-1:0] buf_head;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [CONN_P-1:0] buf_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CONN_W-1:0] rotate_pick;
  logic [CONN_W-1:0] pick;
  bfy_noc_rdata_t flit;
  logic take;
  logic flit_end;

  logic hold_q;
  logic [CONN_W-1:0] owner_q;
  logic [NOC_BEAT_CNT_W-1:0] beat_q;
  logic [CONN_W-1:0] rotate_q;

  // R buffers, by channel
  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_buf
    localparam logic [CONN_W-1:0] CONN_VALUE = CONN_W'(conn);
    logic [BUF_COUNT_W-1:0] count;

    bfy_fifo #(
        .WIDTH($bits(bfy_noc_rdata_t)),
        .DEPTH(NOC_DST_DEPTH)
    ) u_buf (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(ej_rret_write_valid && (ej_rret_write_chan == CONN_VALUE)),
        .wr_ready(buf_ready[conn]),
        .wr_data (ej_rret_write_flit),
        .rd_valid(buf_valid[conn]),
        .rd_ready(flit_end && (pick == CONN_VALUE)),
        .rd_data (buf_head[conn]),
        .count   (count)
    );

    assign buf_empty[conn] = (count == '0);
  end

  // round robin from the channel after the last winner
  always_comb begin
    rotate_pick = rotate_q;
    for (int unsigned step = CONN_P; step > 0; step--) begin
      logic [CONN_W:0] candidate;
      candidate = (CONN_W + 1)'(rotate_q) + (CONN_W + 1)'(step - 1);
      if (candidate >= (CONN_W + 1)'(CONN_P)) begin
        candidate = candidate - (CONN_W + 1)'(CONN_P);
      end
      if (buf_valid[candidate[CONN_W-1:0]]) begin
        rotate_pick = candidate[CONN_W-1:0];
      end
    end
  end

  // A presented flit keeps the port until its last beat, so RVALID and the
  // beat stay stable while RREADY is low.
  assign pick = hold_q ? owner_q : rotate_pick;
  assign flit = buf_head[pick];

  assign rret_req_valid = hold_q || (|buf_valid);
  assign rret_req_id = flit.id;
  assign rret_req_data = flit.beat[beat_q].data;
  assign rret_req_resp = flit.beat[beat_q].resp;
  assign rret_req_last = flit.last && (beat_q == flit.count);

  assign take = rret_req_valid && req_rret_ready;
  assign flit_end = take && (beat_q == flit.count);

  // port owner and beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q   <= 1'b0;
      owner_q  <= '0;
      beat_q   <= '0;
      rotate_q <= '0;
    end else begin
      hold_q <= rret_req_valid && !flit_end;
      if (rret_req_valid) begin
        owner_q <= pick;
      end
      if (take) begin
        beat_q <= flit_end ? '0 : beat_q + 1'b1;
      end
      if (flit_end) begin
        rotate_q <= (pick == CONN_W'(CONN_P - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_free
    localparam logic [CONN_W-1:0] CONN_VALUE = CONN_W'(conn);

    assign rret_inj_free[conn] = flit_end && (pick == CONN_VALUE);
  end

  assign rret_ni_done_valid = take && rret_req_last;
  assign rret_ni_done_id = flit.id;
  assign rret_ni_idle = &buf_empty;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
