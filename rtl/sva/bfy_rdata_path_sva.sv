// Checker for bfy_rdata_path

module bfy_rdata_path_sva
  import bfy_pkg::*;
#(
    localparam bfy_dfi_timing_t TIMING_MAX = '1,
    localparam int TAG_DEPTH =
        (int'(TIMING_MAX.trddata_en) + int'(TIMING_MAX.tphy_rdlat) + int'(NUM_PHASE) - 1)
        / int'(NUM_PHASE),
    localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input bfy_dfi_timing_t                   cfg_dfi_timing,
    input logic                              regs_init_done,
    input bfy_issue_t      [  NUM_PHASE-1:0] sched_issue,
    input logic            [  NUM_PHASE-1:0] dfi_rddata_en,
    input logic            [  NUM_PHASE-1:0] dfi_rddata_valid,
    input bfy_rline_t                        rdp_port_rline,
    input logic            [    NUM_REQ-1:0] rdp_mon_rd_done,
    input logic                              rdp_regs_rd_missing,
    input logic                              rdp_regs_rd_stray,
    input logic                              rdp_regs_idle,
    input logic                              tag_push,
    input logic                              tag_ready,
    input logic                              tag_pop,
    input logic                              tag_valid,
    input logic            [TAG_COUNT_W-1:0] tag_count
);

  // Start checking after the first reset, because a simulation may begin
  // with random flop and pin values. Only this checker flag has an initial
  // value.
  logic reset_seen_q;
  logic checks_on;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_n && reset_seen_q;

  localparam int PHASES = NUM_PHASE;

  // History long enough for clock X + 3 at the field maxima.
  localparam int HIST_LEN = int'(TIMING_MAX.trddata_en) + int'(TIMING_MAX.tphy_rdlat) + PHASES - 1;
  localparam int unsigned OUTSTANDING_W = $clog2(TAG_DEPTH + 2);

  typedef struct packed {
    logic                 valid;
    logic [REQ_W-1:0]     req;
    logic [BUF_IDX_W-1:0] buf_idx;
  } rd_event_t;

  typedef rd_event_t [HIST_LEN-1:0] hist_t;

  // Entry j of the history is the RD at clock 4c - 1 - j, built here from
  // the issue bus alone so the checks below stay independent of the design.
  rd_event_t [NUM_PHASE-1:0] rd_now;
  hist_t hist_q;
  bfy_dfi_timing_t cfg_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic rd_issued;
  logic rd_done_any;
  logic [NUM_PHASE-1:0] expect_en;
  logic [NUM_PHASE-1:0] expect_data;
  logic [NUM_REQ-1:0] expect_done;
  logic [BUF_IDX_W-1:0] expect_buf_idx;
  int data_lat;

  always_comb begin
    for (int p = 0; p < PHASES; p++) begin
      rd_now[p].valid = sched_issue[p].valid && (sched_issue[p].cmd == CMD_RD);
      rd_now[p].req = sched_issue[p].req;
      rd_now[p].buf_idx = sched_issue[p].buf_idx;
    end
  end

  // drop older history on a timing change, the design is idle then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
      cfg_q  <= '0;
    end else begin
      cfg_q  <= cfg_dfi_timing;
      hist_q <= hist_t'({hist_q[HIST_LEN-PHASES-1:0], rd_now[0], rd_now[1], rd_now[2], rd_now[3]});
      if (cfg_dfi_timing != cfg_q) begin
        hist_q[HIST_LEN-1:PHASES] <= '0;
      end
    end
  end

  // count RDs whose line has not completed, one of each per cycle at most
  assign rd_issued   = rd_now[0].valid || rd_now[1].valid || rd_now[2].valid || rd_now[3].valid;
  assign rd_done_any = rdp_mon_rd_done != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(rd_issued) - OUTSTANDING_W'(rd_done_any);
    end
  end

  // derive the expected enables, data clocks and completions
  always_comb begin
    data_lat    = int'(cfg_dfi_timing.trddata_en) + int'(cfg_dfi_timing.tphy_rdlat);
    expect_en   = '0;
    expect_data = '0;
    expect_done = '0;
    expect_buf_idx = '0;
    for (int q = 0; q < PHASES; q++) begin
      for (int i = 0; i < PHASES; i++) begin
        int j;
        j = int'(cfg_dfi_timing.trddata_en) - 1 - q + i;
        if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
          expect_en[q] = 1'b1;
        end
        j = data_lat - 1 - q + i;
        if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
          expect_data[q] = 1'b1;
        end
      end
    end
    for (int i = 0; i < PHASES; i++) begin
      int j;
      j = data_lat - 1 + i;
      if (j >= 0 && j < HIST_LEN && hist_q[j].valid) begin
        expect_done[hist_q[j].req] = 1'b1;
        expect_buf_idx = hist_q[j].buf_idx;
      end
    end
  end

  // no two RDs within four clocks
  bfy_column_spacing_sva u_rd_spacing (
      .clk        (clk),
      .checks_on  (checks_on),
      .column_now ({rd_now[3].valid, rd_now[2].valid, rd_now[1].valid, rd_now[0].valid}),
      .column_prev({hist_q[0].valid, hist_q[1].valid, hist_q[2].valid})
  );

  // issue bus as the design expects it
  a_rddata_en_min :
  assert property (@(posedge clk) disable iff (!checks_on)
      tag_push |-> int'(cfg_dfi_timing.trddata_en) >= int'(TRDDATA_EN_MIN));

  a_cfg_stable_busy :
  assert property (@(posedge clk) disable iff (!checks_on) (cfg_dfi_timing != cfg_q) |-> $past(
      rdp_regs_idle
  ));

  // tag FIFO never overflows or underflows
  a_tag_no_overflow :
  assert property (@(posedge clk) disable iff (!checks_on) tag_push |-> tag_ready);

  a_tag_pop_valid :
  assert property (@(posedge clk) disable iff (!checks_on) tag_pop |-> tag_valid);

  // exactly four enable clocks per RD at trddata_en
  a_en_runs :
  assert property (@(posedge clk) disable iff (!checks_on) dfi_rddata_en == expect_en);

  // completion only for an outstanding RD, one per cycle, at clock X + 3
  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!checks_on)
      (rdp_mon_rd_done != '0) |-> outstanding_q != '0);

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(rdp_mon_rd_done));

  a_done_time :
  assert property (@(posedge clk) disable iff (!checks_on) rdp_mon_rd_done == expect_done);

  // line follows its completion by two cycles
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_line_after_done :
    assert property (@(posedge clk) disable iff (!checks_on)
        rdp_mon_rd_done[r] |-> ##2 rdp_port_rline.valid && (rdp_port_rline.req == REQ_W'(unsigned'(r))));
  end

  a_line_buf_idx :
  assert property (@(posedge clk) disable iff (!checks_on)
      (expect_done != '0) |-> ##2 rdp_port_rline.buf_idx == $past(
      expect_buf_idx, 2
  ));

  a_line_has_done :
  assert property (@(posedge clk) disable iff (!checks_on) rdp_port_rline.valid |-> $past(
      rdp_mon_rd_done != '0, 2
  ));

  // an errored line carries zero data and raises the missing pulse
  a_missing_err :
  assert property (@(posedge clk) disable iff (!checks_on)
      rdp_regs_rd_missing == (rdp_port_rline.valid && rdp_port_rline.err));

  a_err_data_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
      rdp_port_rline.valid && rdp_port_rline.err |-> rdp_port_rline.data == '0);

  // stray data two cycles after the pins
  a_stray_time :
  assert property (@(posedge clk) disable iff (!checks_on) ##2 1'b1 |-> rdp_regs_rd_stray == $past(
      regs_init_done && ((dfi_rddata_valid & ~expect_data) != '0), 2
  ));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
      rdp_regs_idle |-> (dfi_rddata_en == '0) && (rdp_mon_rd_done == '0) && (tag_count == '0));

endmodule

bind bfy_rdata_path bfy_rdata_path_sva u_bfy_rdata_path_sva (.*);
