// Checker for bfy_apb_bridge

module bfy_apb_bridge_sva
  import bfy_pkg::*;
(
    input logic                             pclk,
    input logic                             presetn,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pwrite,
    input logic [           APB_ADDR_W-1:0] apb_paddr,
    input logic [           APB_DATA_W-1:0] apb_pwdata,
    input logic [                      3:0] apb_pstrb,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    input logic                             clk,
    input logic                             rst_n,
    input logic                             bridge_regs_req_valid,
    input logic                             apb_rst_n,
    input logic                             pclk_core_rst_n,
    input logic                             apb_core_arm_q,
    input logic                             apb_core_req_toggle_q,
    input logic                             apb_in_flight,
    input logic                             apb_launch,
    input logic [APB_ADDR_W+APB_DATA_W+4:0] apb_core_req_q,
    input logic                             core_req_seen_q,
    input logic                             core_apb_resp_toggle_q
);

  // APB slave rules
  a_pready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) apb_pready |-> apb_psel && apb_penable);

  a_pslverr_with_pready :
  assert property (@(posedge pclk) disable iff (!presetn) apb_pslverr |-> apb_pready);

  a_pready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) apb_pready |=> !apb_pready);

  a_pready_low_in_reset :
  assert property (@(posedge pclk) !apb_rst_n |-> !apb_pready);

  // APB master rules the bridge relies on
  a_access_after_setup :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) apb_psel && apb_penable && !$past(
      apb_pready
  ) |-> $past(
      apb_psel
  ));

  a_master_payload_stable :
  assert property (@(posedge pclk) disable iff (!apb_rst_n)
      apb_psel && apb_penable && !apb_pready |=>
      $stable(
      apb_pwrite
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // one request in flight, launched only from an armed capture
  a_launch_when_free :
  assert property (@(posedge pclk) disable iff (!pclk_core_rst_n)
      apb_launch |-> !apb_in_flight && !apb_core_arm_q);

  a_toggle_from_arm :
  assert property (@(posedge pclk) disable iff (!pclk_core_rst_n) $changed(
      apb_core_req_toggle_q
  ) |-> $past(
      apb_core_arm_q
  ) && !$past(
      apb_in_flight
  ));

  a_held_request_stable :
  assert property (@(posedge pclk) disable iff (!pclk_core_rst_n)
      apb_in_flight || apb_core_arm_q |=> $stable(
      apb_core_req_q
  ));

  // every request toggle answered exactly once, two cycles after the pulse
  a_valid_on_new_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      core_req_seen_q
  ) == bridge_regs_req_valid);

  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      core_apb_resp_toggle_q
  ) == $past(
      bridge_regs_req_valid, 2
  ));

  a_previous_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      bridge_regs_req_valid |-> core_apb_resp_toggle_q == $past(
      core_req_seen_q
  ));

endmodule

bind bfy_apb_bridge bfy_apb_bridge_sva u_bfy_apb_bridge_sva (.*);
