// Unit testbench top for bfy_axi_port

module tb_bfy_axi_port
  import bfy_pkg::*;
#(
    parameter int unsigned AXI_ID_W  = AXI_ID_W_DEFAULT,
    parameter int unsigned REQ_INDEX = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [   AXI_ID_W-1:0] s_axi_awid,
    input  logic        [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic        [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic        [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic        [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                          s_axi_awlock,
    input  logic        [            3:0] s_axi_awcache,
    input  logic        [            2:0] s_axi_awprot,
    input  logic        [            3:0] s_axi_awqos,
    input  logic                          s_axi_awvalid,
    output logic                          s_axi_awready,
    input  logic        [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic        [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                          s_axi_wlast,
    input  logic                          s_axi_wvalid,
    output logic                          s_axi_wready,
    output logic        [   AXI_ID_W-1:0] s_axi_bid,
    output logic        [ AXI_RESP_W-1:0] s_axi_bresp,
    output logic                          s_axi_bvalid,
    input  logic                          s_axi_bready,
    input  logic        [   AXI_ID_W-1:0] s_axi_arid,
    input  logic        [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic        [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic        [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic        [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                          s_axi_arlock,
    input  logic        [            3:0] s_axi_arcache,
    input  logic        [            2:0] s_axi_arprot,
    input  logic        [            3:0] s_axi_arqos,
    input  logic                          s_axi_arvalid,
    output logic                          s_axi_arready,
    output logic        [   AXI_ID_W-1:0] s_axi_rid,
    output logic        [ AXI_DATA_W-1:0] s_axi_rdata,
    output logic        [ AXI_RESP_W-1:0] s_axi_rresp,
    output logic                          s_axi_rlast,
    output logic                          s_axi_rvalid,
    input  logic                          s_axi_rready,
    input  logic        [   NUM_BANK-1:0] cfg_part_mask,
    input  logic                          regs_port_open,
    input  logic                          regs_port_drain,
    output logic                          port_regs_idle,
    output logic                          port_sched_acc_valid,
    output bfy_access_t                   port_sched_acc,
    input  logic                          sched_port_acc_ready,
    input  logic                          wdp_port_line_read,
    input  logic        [  BUF_IDX_W-1:0] wdp_port_line_idx,
    output bfy_wline_t                    port_wdp_line,
    input  logic                          wdp_port_wr_done,
    input  bfy_rline_t                    rdp_port_rline
);

  // Hold the port in reset from time zero. The simulator starts from random
  // state and can see a clock edge before the testbench drives the reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic port_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign port_rst_n = rst_n && reset_seen_q;

  bfy_axi_port #(
      .AXI_ID_W (AXI_ID_W),
      .REQ_INDEX(REQ_INDEX)
  ) u_port (
      .rst_n(port_rst_n),
      .*
  );

endmodule
