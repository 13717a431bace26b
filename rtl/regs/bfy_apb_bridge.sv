// APB4 to core register bridge

// The protection type (apb_pprot) is ignored, so its port is never read.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module bfy_apb_bridge
  import bfy_pkg::*;
(
    // APB domain
    input  logic                  pclk,
    input  logic                  presetn,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // core domain
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  bridge_regs_req_valid,
    output logic                  bridge_regs_req_write,
    output logic [APB_ADDR_W-1:0] bridge_regs_req_addr,
    output logic [APB_DATA_W-1:0] bridge_regs_req_wdata,
    output logic [           3:0] bridge_regs_req_strb,
    input  logic [APB_DATA_W-1:0] regs_bridge_resp_rdata,
    input  logic                  regs_bridge_resp_err
);

  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } bridge_req_t;

  // Reset scheme. The request toggle, the held request and the response
  // synchronizer on the pclk side are reset by the core reset (synchronized
  // into pclk), never by presetn. Both ends of each toggle therefore return
  // to zero together, and an APB reset cannot flip the request toggle that
  // the core watches. An APB reset only clears the transfer state below, and
  // a request already launched is answered by the core exactly once.
  //
  // A launch takes two pclk edges. The first captures the request and arms
  // the launch, the second flips the toggle only if presetn is still
  // released. A presetn assertion that disturbs the capture is seen at the
  // second edge and drops the launch, so a half-captured request never
  // crosses.
  //
  // While the core is in reset the crossing flops are held, so a launch
  // finds no toggle in flight at the next edge and takes the response
  // register at its reset value (error, zero data). A transfer in flight when
  // the core reset asserts ends the same way.

  logic apb_rst_n;
  logic core_rst_n_q;
  logic pclk_core_rst_n;

  // APB transfer state, reset by presetn
  logic apb_wait_q;
  logic apb_resp_seen_q;
  logic apb_pready_q;
  logic apb_pslverr_q;
  logic [APB_DATA_W-1:0] apb_prdata_q;

  // crossing state on the pclk side, reset by the core reset
  logic apb_core_arm_q;
  logic apb_core_req_toggle_q;
  bridge_req_t apb_core_req_q;
  logic core_apb_resp_toggle_sync;

  // core side
  logic apb_core_req_toggle_sync;
  logic core_req_seen_q;
  logic core_req_new;
  logic core_req_valid_q;
  logic core_resp_pending_q;
  bridge_req_t core_req_q;
  logic core_apb_resp_toggle_q;
  logic [APB_DATA_W-1:0] core_apb_resp_rdata_q;
  logic core_apb_resp_err_q;

  logic apb_access;
  logic apb_in_flight;
  logic apb_busy;
  logic apb_launch;
  bridge_req_t apb_req;

  // synchronize both resets into pclk
  bfy_reset_sync u_apb_reset_sync (
      .clk       (pclk),
      .arst_n    (presetn),
      .rst_n_sync(apb_rst_n)
  );

  // Take the core reset into pclk from a flop of its own. The core reset net
  // fans out to every core flop and stays unbuffered until placement, and the
  // extra clk cycle only delays the release seen on the APB side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_rst_n_q <= 1'b0;
    end else begin
      core_rst_n_q <= 1'b1;
    end
  end

  bfy_reset_sync u_core_reset_sync (
      .clk       (pclk),
      .arst_n    (core_rst_n_q),
      .rst_n_sync(pclk_core_rst_n)
  );

  bfy_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_resp_toggle_sync (
      .clk    (pclk),
      .rst_n  (pclk_core_rst_n),
      .async_d(core_apb_resp_toggle_q),
      .sync_q (core_apb_resp_toggle_sync)
  );

  // decode the APB transfer
  assign apb_access = apb_psel && apb_penable && !apb_pready_q;
  assign apb_in_flight = apb_core_req_toggle_q ^ core_apb_resp_toggle_sync;
  assign apb_busy = apb_in_flight || apb_core_arm_q;
  assign apb_launch = apb_rst_n && apb_access && !apb_wait_q && !apb_resp_seen_q && !apb_busy;

  assign apb_req.write = apb_pwrite;
  assign apb_req.addr = apb_paddr;
  assign apb_req.wdata = apb_pwdata;
  assign apb_req.strb = apb_pstrb;

  // capture and launch the request
  always_ff @(posedge pclk or negedge pclk_core_rst_n) begin
    if (!pclk_core_rst_n) begin
      apb_core_arm_q <= 1'b0;
      apb_core_req_q <= '0;
    end else begin
      if (apb_launch || apb_core_arm_q) begin
        apb_core_arm_q <= apb_launch;
      end
      if (apb_launch) begin
        apb_core_req_q <= apb_req;
      end
    end
  end

  // flip the request toggle one edge after capture
  always_ff @(posedge pclk or negedge pclk_core_rst_n) begin
    if (!pclk_core_rst_n) begin
      apb_core_req_toggle_q <= 1'b0;
    end else if (apb_core_arm_q && apb_rst_n) begin
      apb_core_req_toggle_q <= !apb_core_req_toggle_q;
    end
  end

  // track the transfer and drive the response
  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_wait_q      <= 1'b0;
      apb_resp_seen_q <= 1'b0;
      apb_pready_q    <= 1'b0;
      apb_pslverr_q   <= 1'b0;
      apb_prdata_q    <= '0;
    end else begin
      if (apb_launch) begin
        apb_wait_q <= 1'b1;
      end else if (apb_wait_q && !apb_busy) begin
        apb_wait_q <= 1'b0;
      end

      // Take the response one edge after the toggle returns, so that data
      // reset by a core reset in the same cycle has settled.
      if (apb_resp_seen_q || (apb_wait_q && !apb_busy)) begin
        apb_resp_seen_q <= apb_wait_q && !apb_busy;
      end

      if (apb_pready_q || apb_resp_seen_q) begin
        apb_pready_q <= !apb_pready_q && apb_resp_seen_q && apb_access;
      end

      if (apb_resp_seen_q) begin
        apb_pslverr_q <= core_apb_resp_err_q;
        apb_prdata_q  <= core_apb_resp_rdata_q;
      end
    end
  end

  assign apb_pready  = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q && apb_pready_q;
  assign apb_prdata  = apb_prdata_q;

  // bring the request toggle into the core
  bfy_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_req_toggle_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_d(apb_core_req_toggle_q),
      .sync_q (apb_core_req_toggle_sync)
  );

  assign core_req_new = (apb_core_req_toggle_sync != core_req_seen_q);

  // accept a new request, the held request is stable while the toggle travels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_req_seen_q     <= 1'b0;
      core_req_valid_q    <= 1'b0;
      core_resp_pending_q <= 1'b0;
      core_req_q          <= '0;
    end else begin
      if (core_req_new) begin
        core_req_seen_q <= apb_core_req_toggle_sync;
        core_req_q      <= apb_core_req_q;
      end
      if (core_req_valid_q || core_req_new) begin
        core_req_valid_q <= core_req_new;
      end
      if (core_resp_pending_q || core_req_valid_q) begin
        core_resp_pending_q <= core_req_valid_q;
      end
    end
  end

  assign bridge_regs_req_valid = core_req_valid_q;
  assign bridge_regs_req_write = core_req_q.write;
  assign bridge_regs_req_addr  = core_req_q.addr;
  assign bridge_regs_req_wdata = core_req_q.wdata;
  assign bridge_regs_req_strb  = core_req_q.strb;

  // Return the response. It resets to an error with zero data, which is what
  // the APB side takes when a core reset returns the toggles to zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_apb_resp_toggle_q <= 1'b0;
      core_apb_resp_rdata_q  <= '0;
      core_apb_resp_err_q    <= 1'b1;
    end else if (core_resp_pending_q) begin
      core_apb_resp_toggle_q <= core_req_seen_q;
      core_apb_resp_rdata_q  <= regs_bridge_resp_rdata;
      core_apb_resp_err_q    <= regs_bridge_resp_err;
    end
  end

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
