// Checker for bfy_lat_mon

module bfy_lat_mon_sva
  import bfy_pkg::*;
#(
    localparam int unsigned NUM_DIR = 2,
    localparam int unsigned MON_DEPTH = PORT_RBUF_LINES,
    localparam int unsigned MON_COUNT_W = $clog2(MON_DEPTH + 1)
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input bfy_start_t [NUM_REQ-1:0]                                  sched_mon_start,
    input logic       [NUM_REQ-1:0]                                  wdp_mon_wr_done,
    input logic       [NUM_REQ-1:0]                                  rdp_mon_rd_done,
    input logic                                                      cfg_mon_en,
    input logic                                                      regs_mon_clear,
    input logic       [NUM_REQ-1:0][VIOL_CNT_W-1:0]                  mon_regs_viol_cnt,
    input logic       [NUM_REQ-1:0]                                  mon_regs_viol_set,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0]                  head_valid_q,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0]                  head_first_over,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0]                  start_over,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_push,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_pop,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_valid,
    input logic       [NUM_REQ-1:0][   NUM_DIR-1:0][MON_COUNT_W-1:0] fifo_count_q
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

  localparam int unsigned IN_FLIGHT_MAX = PORT_RBUF_LINES;
  localparam int unsigned IN_FLIGHT_W = $clog2(IN_FLIGHT_MAX + 2) + 1;
  localparam int unsigned SEQ_W = 16;

  logic [NUM_REQ-1:0][NUM_DIR-1:0] start_dir;
  logic [NUM_REQ-1:0][NUM_DIR-1:0] done_dir;
  logic [NUM_REQ-1:0][NUM_DIR-1:0][IN_FLIGHT_W-1:0] in_flight_q;
  logic [NUM_REQ-1:0][NUM_DIR-1:0][SEQ_W-1:0] done_seq_q;
  logic [NUM_REQ-1:0][NUM_DIR-1:0][SEQ_W-1:0] over_seq_q;
  logic [NUM_REQ-1:0][NUM_DIR-1:0] over_seen_q;
  logic [NUM_REQ-1:0][NUM_DIR-1:0] count_now;

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    for (genvar d = 0; d < NUM_DIR; d++) begin : g_dir
      assign start_dir[r][d] = sched_mon_start[r].valid
          && (sched_mon_start[r].acc_class[1] == (d == 1));
      assign done_dir[r][d] = (d == 1) ? wdp_mon_wr_done[r] : rdp_mon_rd_done[r];
      assign count_now[r][d] = head_first_over[r][d] || start_over[r][d];

      // Count accesses in flight, and number them by completion, so a
      // second count for the head access shows as a repeated number.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_flight_q[r][d] <= '0;
          done_seq_q[r][d]  <= '0;
          over_seq_q[r][d]  <= '0;
          over_seen_q[r][d] <= 1'b0;
        end else begin
          in_flight_q[r][d] <= in_flight_q[r][d] + IN_FLIGHT_W'(start_dir[r][d])
              - IN_FLIGHT_W'(done_dir[r][d]);
          if (done_dir[r][d]) begin
            done_seq_q[r][d] <= done_seq_q[r][d] + 1'b1;
          end
          if (count_now[r][d]) begin
            over_seen_q[r][d] <= 1'b1;
            over_seq_q[r][d]  <= done_seq_q[r][d];
          end
        end
      end

      // a port keeps at most 8 lines of a direction in flight
      a_in_flight_bound :
      assert property (@(posedge clk) disable iff (!checks_on)
          in_flight_q[r][d] <= IN_FLIGHT_W'(IN_FLIGHT_MAX));

      // start FIFO never overflows or underflows
      a_fifo_no_overflow :
      assert property (@(posedge clk) disable iff (!checks_on)
          fifo_push[r][d] |-> (fifo_count_q[r][d] != MON_COUNT_W'(MON_DEPTH)));

      a_fifo_pop_valid :
      assert property (@(posedge clk) disable iff (!checks_on) fifo_pop[r][d] |-> fifo_valid[r][d]);

      a_fifo_behind_head :
      assert property (@(posedge clk) disable iff (!checks_on)
          (fifo_count_q[r][d] != '0) |-> head_valid_q[r][d]);

      // every completion has a started access
      a_done_has_start :
      assert property (@(posedge clk) disable iff (!checks_on) done_dir[r][d] |-> head_valid_q[r][d]);

      // a violation is counted at most once per access
      a_over_once :
      assert property (@(posedge clk) disable iff (!checks_on)
          count_now[r][d] |-> !(over_seen_q[r][d] && (over_seq_q[r][d] == done_seq_q[r][d])));

      // an access seen at age 1 is compared only while no older one is left
      a_start_over_oldest :
      assert property (@(posedge clk) disable iff (!checks_on)
          start_over[r][d] |-> !head_valid_q[r][d] && start_dir[r][d]);
    end : g_dir

    // the count moves only on a violation or a clear
    a_viol_cnt_step :
    assert property (@(posedge clk) disable iff (!checks_on) !$past(
        regs_mon_clear
    ) && (mon_regs_viol_cnt[r] != $past(
        mon_regs_viol_cnt[r]
    )) |-> $past(
        mon_regs_viol_set[r]
    ) && (mon_regs_viol_cnt[r] > $past(
        mon_regs_viol_cnt[r]
    )));
  end : g_req

  // the count only moves while the monitor is enabled
  a_viol_needs_en :
  assert property (@(posedge clk) disable iff (!checks_on) (mon_regs_viol_set != '0) |-> $past(
      cfg_mon_en
  ));

endmodule

bind bfy_lat_mon bfy_lat_mon_sva u_bfy_lat_mon_sva (.*);
