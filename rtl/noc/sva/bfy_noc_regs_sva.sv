// Checker for bfy_noc_regs

module bfy_noc_regs_sva
  import bfy_pkg::APB_ADDR_W;
  import bfy_pkg::APB_DATA_W;
  import bfy_noc_pkg::*;
#(
    parameter  int unsigned NX_P       = NOC_NX,
    parameter  int unsigned NY_P       = NOC_NY,
    localparam int unsigned NUM_NODE_P = NX_P * NY_P,
    localparam int unsigned NUM_FLOW_P = 2 * NX_P * (NY_P - 1) * NX_P
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    bridge_regs_req_valid,
    input logic                                                    bridge_regs_req_write,
    // Only the word address is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [    APB_ADDR_W-1:0]                     bridge_regs_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [    APB_DATA_W-1:0]                     bridge_regs_req_wdata,
    input logic           [               3:0]                     bridge_regs_req_strb,
    input bfy_noc_table_t [    NUM_NODE_P-1:0]                     regs_noc_table,
    input logic           [  NOC_PERIOD_W-1:0]                     regs_noc_period,
    input logic           [NOC_CHAN_POS_W-1:0]                     regs_noc_chan_pos,
    input logic                                                    regs_noc_run,
    input logic                                                    regs_check_start,
    input logic                                                    regs_noc_start,
    input logic                                                    check_regs_busy,
    input logic                                                    check_regs_done,
    input logic                                                    check_regs_pass,
    input logic                                                    mesh_regs_idle,
    input logic                                                    idle_q,
    input logic                                                    start_wanted_q,
    input logic                                                    mon_clear,
    input logic           [        ERR_COLL:0]                     err_q,
    input logic                                                    ie_check_q,
    input logic                                                    ie_coll_q,
    input logic                                                    ie_viol_q,
    input logic           [    NUM_FLOW_P-1:0]                     viol_bits_q,
    input logic           [    NUM_FLOW_P-1:0]                     viol_clear,
    input logic           [    NUM_FLOW_P-1:0][     NOC_LAT_W-1:0] maxlat_q,
    input logic           [    NUM_FLOW_P-1:0][NOC_VIOL_CNT_W-1:0] viol_cnt_q,
    input logic                                                    irq
);

  localparam int unsigned NUM_REQ_P = NX_P * (NY_P - 1);
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(NOC_REG_CTRL / 4);
  localparam logic [WORD_W-1:0] WORD_ERR = WORD_W'(NOC_REG_ERR / 4);

  logic full_write;
  logic schedule_write;
  logic ctrl_write;
  logic err_write;
  logic bad_peer;

  // requests recomputed from the ports
  assign full_write = bridge_regs_req_valid && bridge_regs_req_write &&
      (bridge_regs_req_strb == 4'hF);
  assign schedule_write = full_write && !regs_noc_run && idle_q && mesh_regs_idle &&
      !check_regs_busy;
  assign ctrl_write = full_write && (bridge_regs_req_addr[APB_ADDR_W-1:2] == WORD_CTRL);
  assign err_write = full_write && (bridge_regs_req_addr[APB_ADDR_W-1:2] == WORD_ERR);

  // find a valid entry that names a peer the node lacks
  always_comb begin
    bad_peer = 1'b0;
    for (int unsigned n = 0; n < NUM_NODE_P; n++) begin
      for (int unsigned s = 0; s < NOC_SLOTS; s++) begin
        if (regs_noc_table[n][s].valid && (32'(regs_noc_table[n][s].peer) >= (node_is_mem(
                n, NX_P, NY_P
            ) ? NUM_REQ_P : NX_P))) begin
          bad_peer = 1'b1;
        end
      end
    end
  end

  // schedule changes only by a write while stopped and idle
  a_table_stopped_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_noc_table
  ) |-> $past(
      schedule_write
  ));

  a_period_stopped_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_noc_period
  ) |-> $past(
      schedule_write
  ));

  a_chan_pos_stopped_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_noc_chan_pos
  ) |-> $past(
      schedule_write
  ));

  // stored values keep to their ranges
  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(regs_noc_period) >= 1) && (32'(regs_noc_period) <= NOC_SLOTS));

  a_chan_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_noc_chan_pos >= NOC_CHAN_POS_W'(NOC_CHAN_POS_MIN)) &&
      (regs_noc_chan_pos <= NOC_CHAN_POS_W'(NOC_CHAN_POS_MAX)));

  a_table_peers :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_peer);

  // start sequence
  a_check_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_check_start || (ctrl_write && bridge_regs_req_wdata[CTRL_RUN] && !regs_noc_run &&
                            idle_q && mesh_regs_idle && !check_regs_busy));

  a_start_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) regs_noc_start |-> $past(
      check_regs_done && check_regs_pass && start_wanted_q
  ));

  // start kept through the walk
  a_start_kept_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_wanted_q && !check_regs_done |=> start_wanted_q);

  a_run_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_regs_done && check_regs_pass && start_wanted_q |=> regs_noc_run && regs_noc_start);

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_noc_start |=> !regs_noc_start);

  a_run_rises_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(regs_noc_run) |-> regs_noc_start);

  a_run_falls_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      regs_noc_run
  ) |-> $past(
      ctrl_write && !bridge_regs_req_wdata[CTRL_RUN]
  ));

  // sticky bits clear only by a write of one or a monitor clear
  for (genvar e = 0; e <= ERR_COLL; e++) begin : g_err
    a_err_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        err_q[e]
    ) |-> $past(
        err_write && bridge_regs_req_wdata[e]
    ));
  end

  for (genvar f = 0; f < NUM_FLOW_P; f++) begin : g_flow
    a_viol_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        viol_bits_q[f]
    ) |-> $past(
        viol_clear[f] || mon_clear
    ));

    a_maxlat_rises :
    assert property (@(posedge clk) disable iff (!rst_n) (maxlat_q[f] < $past(
        maxlat_q[f]
    )) |-> $past(
        mon_clear
    ));

    a_viol_cnt_rises :
    assert property (@(posedge clk) disable iff (!rst_n) (viol_cnt_q[f] < $past(
        viol_cnt_q[f]
    )) |-> $past(
        mon_clear
    ));
  end

  // interrupt follows the enabled sticky bits by one cycle
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (ie_check_q && err_q[ERR_CHECK]) || (ie_coll_q && err_q[ERR_COLL]) ||
      (ie_viol_q && (viol_bits_q != '0))
  ));

endmodule

bind bfy_noc_regs bfy_noc_regs_sva #(
    .NX_P(NX_P),
    .NY_P(NY_P)
) u_bfy_noc_regs_sva (.*);
