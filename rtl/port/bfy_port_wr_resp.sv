// B channel

module bfy_port_wr_resp
  import bfy_pkg::*;
#(
    parameter  int unsigned AXI_ID_W = AXI_ID_W_DEFAULT,
    localparam int unsigned NLINES_W = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic                  wrf_wrb_desc_valid,
    input  logic                  wrf_wrb_desc_data_done,
    input  logic [  AXI_ID_W-1:0] wrf_wrb_desc_id,
    input  logic [AXI_RESP_W-1:0] wrf_wrb_desc_resp,
    input  logic [  NLINES_W-1:0] wrf_wrb_desc_lines,
    output logic                  wrb_wrf_burst_next,
    output logic                  wrb_wrf_burst_done,
    input  logic                  wdp_port_wr_done
);

  // Completed lines not yet matched to a burst. Lines complete in WR order,
  // which is burst order, so the count belongs to the oldest bursts.
  localparam int unsigned DONE_W = NLINES_W + 1;

  logic [DONE_W-1:0] done_count_q;
  logic [DONE_W-1:0] done_count;
  logic head_ready;
  logic load;
  logic bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic [AXI_RESP_W-1:0] bresp_q;

  // count the completion of this cycle too, so B follows it by one cycle
  always_comb begin
    done_count = done_count_q + DONE_W'(wdp_port_wr_done);
    head_ready = wrf_wrb_desc_valid && wrf_wrb_desc_data_done
        && (done_count >= DONE_W'(wrf_wrb_desc_lines));
    load = head_ready && (!bvalid_q || s_axi_bready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
    end else if (load || wdp_port_wr_done) begin
      done_count_q <= done_count - (load ? DONE_W'(wrf_wrb_desc_lines) : '0);
    end
  end

  // load the B output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bid_q    <= '0;
      bresp_q  <= AXI_RESP_OKAY;
    end else if (load) begin
      bvalid_q <= 1'b1;
      bid_q    <= wrf_wrb_desc_id;
      bresp_q  <= wrf_wrb_desc_resp;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bid = bid_q;
  assign s_axi_bresp = bresp_q;

  assign wrb_wrf_burst_next = load;
  assign wrb_wrf_burst_done = bvalid_q && s_axi_bready;

endmodule
