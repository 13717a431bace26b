// Checker for bfy_regs

module bfy_regs_sva
  import bfy_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           bridge_regs_req_valid,
    input logic                                           bridge_regs_req_write,
    // Only the word address and the low data bits are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            [APB_ADDR_W-1:0]               bridge_regs_req_addr,
    input logic            [APB_DATA_W-1:0]               bridge_regs_req_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [           3:0]               bridge_regs_req_strb,
    input bfy_timing_t                                    cfg_timing,
    input bfy_dfi_timing_t                                cfg_dfi_timing,
    input logic            [    NUM_MR-1:0][    MR_W-1:0] cfg_mr,
    input logic            [   NUM_REQ-1:0][NUM_BANK-1:0] cfg_part,
    input logic                                           regs_mon_clear,
    input logic                                           regs_sched_init_start,
    input logic                                           regs_sched_reseq_start,
    input logic                                           regs_sched_reseq_mrs,
    input logic                                           regs_port_open,
    input logic                                           regs_port_drain,
    input logic                                           sched_regs_init_done,
    input logic                                           sched_regs_init_busy,
    input logic                                           sched_regs_reseq_busy,
    input logic                                           sched_regs_ref_pending,
    input logic                                           sched_regs_idle,
    input logic            [   NUM_REQ-1:0]               port_regs_idle,
    input logic                                           wdp_regs_idle,
    input logic                                           rdp_regs_idle,
    input logic            [   NUM_ERR-1:0]               err_q,
    input logic            [   NUM_ERR-1:0]               err_irq_en_q,
    input logic            [   NUM_REQ-1:0]               viol_q,
    input logic            [   NUM_REQ-1:0]               viol_irq_en_q,
    input logic                                           irq
);

  logic drained;
  logic pre_init;
  logic full_write;
  logic legal_drain_write;
  logic err_write;
  logic viol_write;

  // legality recomputed from the ports
  assign drained = regs_port_drain && sched_regs_idle && (&port_regs_idle) && wdp_regs_idle &&
      rdp_regs_idle && !sched_regs_ref_pending && !sched_regs_reseq_busy;
  assign pre_init = !sched_regs_init_done && !sched_regs_init_busy && !regs_sched_init_start;
  assign full_write = bridge_regs_req_valid && bridge_regs_req_write &&
      (bridge_regs_req_strb == 4'hF);
  assign legal_drain_write = full_write && (drained || pre_init);
  assign err_write = full_write && (bridge_regs_req_addr[APB_ADDR_W-1:2] == REG_ERR[APB_ADDR_W-1:2]);
  assign viol_write = full_write &&
      (bridge_regs_req_addr[APB_ADDR_W-1:2] == REG_VIOL[APB_ADDR_W-1:2]);

  // drain-only configuration changes only on a legal write
  a_timing_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cfg_timing
  ) |-> $past(
      legal_drain_write
  ));

  a_dfi_timing_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cfg_dfi_timing
  ) |-> $past(
      legal_drain_write
  ));

  a_mr_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cfg_mr
  ) |-> $past(
      legal_drain_write
  ));

  a_part_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cfg_part
  ) |-> $past(
      legal_drain_write
  ));

  // stored values keep to their limits
  a_timing_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_timing.t_rrd_s >= T_SHORT_W'(T_RRD_S_MIN)) &&
      (cfg_timing.t_ccd_s >= T_SHORT_W'(T_CCD_S_MIN)));

  a_dfi_timing_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_dfi_timing.tphy_wrlat >= 6'(TPHY_WRLAT_MIN)) &&
      (cfg_dfi_timing.trddata_en >= 6'(TRDDATA_EN_MIN)));

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_part
    a_part_count :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        cfg_part[r]
    ) inside {0, 1, 2, 4, 8, 16});

    for (genvar s = r + 1; s < NUM_REQ; s++) begin : g_other
      a_part_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n) (cfg_part[r] & cfg_part[s]) == '0);
    end
  end

  // control pulses
  a_init_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_init_start |-> $past(
      legal_drain_write
  ));

  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_init_start |=> !regs_sched_init_start);

  a_mon_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mon_clear |=> !regs_mon_clear);

  a_reseq_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_reseq_start |=> !regs_sched_reseq_start);

  a_reseq_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_reseq_start |-> $past(
      regs_port_drain
  ) && !regs_port_drain && sched_regs_init_done);

  a_reseq_mrs_with_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_reseq_mrs |-> regs_sched_reseq_start);

  a_start_closes_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_sched_reseq_start || regs_sched_init_start |-> !regs_port_open);

  a_open_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_port_open |-> sched_regs_init_done && !sched_regs_reseq_busy);

  // sticky bits clear only by a write of one
  for (genvar e = 0; e < NUM_ERR; e++) begin : g_err
    a_err_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        err_q[e]
    ) |-> $past(
        err_write && bridge_regs_req_wdata[e]
    ));
  end

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_viol
    a_viol_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        viol_q[r]
    ) |-> $past(
        viol_write && bridge_regs_req_wdata[r]
    ));
  end

  // interrupt follows the enabled sticky bits by one cycle
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      ((err_q & err_irq_en_q) != '0) || ((viol_q & viol_irq_en_q) != '0)
  ));

endmodule

bind bfy_regs bfy_regs_sva u_bfy_regs_sva (.*);
