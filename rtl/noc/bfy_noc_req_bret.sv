// Requestor NI write response return

// Credits keep every write within its buffer, so only the checker reads
// the buffers' ready.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on

module bfy_noc_req_bret
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned CONN_P = NOC_NUM_CH,
    localparam int unsigned CONN_W = (CONN_P > 1) ? $clog2(CONN_P) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // B flit from the eject unit
    input  logic                            ej_bret_write_valid,
    input  logic           [    CONN_W-1:0] ej_bret_write_chan,
    input  bfy_noc_bresp_t                  ej_bret_write_resp,
    // AXI B channel
    output logic                            bret_req_valid,
    input  logic                            req_bret_ready,
    output logic           [  NOC_ID_W-1:0] bret_req_id,
    output logic           [NOC_RESP_W-1:0] bret_req_resp,
    // buffer entries freed, by channel
    output logic           [    CONN_P-1:0] bret_inj_free,
    output logic                            bret_ni_idle
);

  localparam int unsigned BUF_COUNT_W = $clog2(NOC_DST_DEPTH + 1);

  logic [CONN_P-1:0] buf_valid;
  logic [CONN_P-1:0] buf_empty;
  bfy_noc_bresp_t [CONN_P-1:0] buf_head;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [CONN_P-1:0] buf_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CONN_W-1:0] rotate_pick;
  logic [CONN_W-1:0] pick;
  bfy_noc_bresp_t resp;
  logic take;

  logic hold_q;
  logic [CONN_W-1:0] owner_q;
  logic [CONN_W-1:0] rotate_q;

  // B buffers, by channel
  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_buf
    localparam logic [CONN_W-1:0] CONN_VALUE = CONN_W'(conn);
    logic [BUF_COUNT_W-1:0] count;

    bfy_fifo #(
        .WIDTH($bits(bfy_noc_bresp_t)),
        .DEPTH(NOC_DST_DEPTH)
    ) u_buf (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(ej_bret_write_valid && (ej_bret_write_chan == CONN_VALUE)),
        .wr_ready(buf_ready[conn]),
        .wr_data (ej_bret_write_resp),
        .rd_valid(buf_valid[conn]),
        .rd_ready(take && (pick == CONN_VALUE)),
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

  // A presented response keeps the port until BREADY.
  assign pick = hold_q ? owner_q : rotate_pick;
  assign resp = buf_head[pick];

  assign bret_req_valid = hold_q || (|buf_valid);
  assign bret_req_id = resp.id;
  assign bret_req_resp = resp.resp;
  assign take = bret_req_valid && req_bret_ready;

  // port owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q   <= 1'b0;
      owner_q  <= '0;
      rotate_q <= '0;
    end else begin
      hold_q <= bret_req_valid && !take;
      if (bret_req_valid) begin
        owner_q <= pick;
      end
      if (take) begin
        rotate_q <= (pick == CONN_W'(CONN_P - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  for (genvar conn = 0; conn < CONN_P; conn++) begin : g_free
    localparam logic [CONN_W-1:0] CONN_VALUE = CONN_W'(conn);

    assign bret_inj_free[conn] = take && (pick == CONN_VALUE);
  end

  assign bret_ni_idle = &buf_empty;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
