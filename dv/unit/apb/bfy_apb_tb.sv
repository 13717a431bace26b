// APB bridge and register file harness

module bfy_apb_tb
  import bfy_pkg::*;
(
    input  logic                  pclk,
    input  logic                  presetn,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    input logic clk,
    input logic rst_n,

    output bfy_timing_t                                                 cfg_timing,
    output bfy_dfi_timing_t                                             cfg_dfi_timing,
    output logic            [     NUM_MR-1:0][     MR_W-1:0]            cfg_mr,
    output logic            [    NUM_REQ-1:0][ NUM_BANK-1:0]            cfg_part,
    output logic                                                        cfg_train_en,
    output logic                                                        cfg_mon_en,
    output logic            [    NUM_REQ-1:0][NUM_CLASS-1:0][LAT_W-1:0] cfg_bound,
    output logic            [REF_DELAY_W-1:0]                           cfg_ref_limit,
    output logic                                                        regs_mon_clear,
    output logic                                                        regs_sched_init_start,
    output logic                                                        regs_sched_reseq_start,
    output logic                                                        regs_sched_reseq_mrs,
    output logic                                                        regs_port_open,
    output logic                                                        regs_port_drain,

    input logic                                              sched_regs_init_done,
    input logic                                              sched_regs_init_busy,
    input logic                                              sched_regs_reseq_busy,
    input logic                                              sched_regs_ref_pending,
    input logic                                              sched_regs_idle,
    input logic [    NUM_REQ-1:0]                            port_regs_idle,
    input logic                                              wdp_regs_idle,
    input logic                                              rdp_regs_idle,
    input logic                                              rdp_regs_rd_missing,
    input logic                                              rdp_regs_rd_stray,
    input logic [    NUM_REQ-1:0][ NUM_CLASS-1:0][LAT_W-1:0] mon_regs_maxlat,
    input logic [    NUM_REQ-1:0][VIOL_CNT_W-1:0]            mon_regs_viol_cnt,
    input logic [    NUM_REQ-1:0]                            mon_regs_viol_set,
    input logic [REF_DELAY_W-1:0]                            mon_regs_ref_max,
    input logic                                              mon_regs_ref_late,

    output logic irq
);

  logic core_rst_n;

  // Hold assertions off until the testbench has run both clocks with both
  // resets asserted. From random initial state a reset that starts low
  // has no falling edge, so the reset flops take it only at the first clock.
  logic assertions_on = 1'b0;

  initial $assertoff;

  always @(posedge assertions_on) $asserton;

  logic bridge_regs_req_valid;
  logic bridge_regs_req_write;
  logic [APB_ADDR_W-1:0] bridge_regs_req_addr;
  logic [APB_DATA_W-1:0] bridge_regs_req_wdata;
  logic [3:0] bridge_regs_req_strb;
  logic [APB_DATA_W-1:0] regs_bridge_resp_rdata;
  logic regs_bridge_resp_err;

  // release the core reset as the top level does
  bfy_reset_sync u_core_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .rst_n_sync(core_rst_n)
  );

  bfy_apb_bridge u_bridge (
      .pclk                  (pclk),
      .presetn               (presetn),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .bridge_regs_req_valid (bridge_regs_req_valid),
      .bridge_regs_req_write (bridge_regs_req_write),
      .bridge_regs_req_addr  (bridge_regs_req_addr),
      .bridge_regs_req_wdata (bridge_regs_req_wdata),
      .bridge_regs_req_strb  (bridge_regs_req_strb),
      .regs_bridge_resp_rdata(regs_bridge_resp_rdata),
      .regs_bridge_resp_err  (regs_bridge_resp_err)
  );

  bfy_regs u_regs (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .bridge_regs_req_valid (bridge_regs_req_valid),
      .bridge_regs_req_write (bridge_regs_req_write),
      .bridge_regs_req_addr  (bridge_regs_req_addr),
      .bridge_regs_req_wdata (bridge_regs_req_wdata),
      .bridge_regs_req_strb  (bridge_regs_req_strb),
      .regs_bridge_resp_rdata(regs_bridge_resp_rdata),
      .regs_bridge_resp_err  (regs_bridge_resp_err),
      .cfg_timing            (cfg_timing),
      .cfg_dfi_timing        (cfg_dfi_timing),
      .cfg_mr                (cfg_mr),
      .cfg_part              (cfg_part),
      .cfg_train_en          (cfg_train_en),
      .cfg_mon_en            (cfg_mon_en),
      .cfg_bound             (cfg_bound),
      .cfg_ref_limit         (cfg_ref_limit),
      .regs_mon_clear        (regs_mon_clear),
      .regs_sched_init_start (regs_sched_init_start),
      .regs_sched_reseq_start(regs_sched_reseq_start),
      .regs_sched_reseq_mrs  (regs_sched_reseq_mrs),
      .regs_port_open        (regs_port_open),
      .regs_port_drain       (regs_port_drain),
      .sched_regs_init_done  (sched_regs_init_done),
      .sched_regs_init_busy  (sched_regs_init_busy),
      .sched_regs_reseq_busy (sched_regs_reseq_busy),
      .sched_regs_ref_pending(sched_regs_ref_pending),
      .sched_regs_idle       (sched_regs_idle),
      .port_regs_idle        (port_regs_idle),
      .wdp_regs_idle         (wdp_regs_idle),
      .rdp_regs_idle         (rdp_regs_idle),
      .rdp_regs_rd_missing   (rdp_regs_rd_missing),
      .rdp_regs_rd_stray     (rdp_regs_rd_stray),
      .mon_regs_maxlat       (mon_regs_maxlat),
      .mon_regs_viol_cnt     (mon_regs_viol_cnt),
      .mon_regs_viol_set     (mon_regs_viol_set),
      .mon_regs_ref_max      (mon_regs_ref_max),
      .mon_regs_ref_late     (mon_regs_ref_late),
      .irq                   (irq)
  );

endmodule
