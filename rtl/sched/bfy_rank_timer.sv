// Rank timing tracker

module bfy_rank_timer
  import bfy_pkg::*;
#(
    parameter int unsigned NUM_BG_P = NUM_BG
) (
    input logic clk,
    input logic rst_n,
    // Only the rank gaps and CWL are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bfy_timing_t cfg_timing,
    // Only valid, command and bank group are read here.
    input bfy_issue_t [NUM_PHASE-1:0] arb_rank_place,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_act_ok,
    output logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_rd_ok,
    output logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rank_arb_wr_ok
);

  localparam int unsigned GAP_W = T_SHORT_W + 2;
  localparam int unsigned NUM_FAW = 4;
  localparam logic [GAP_W:0] CYCLE_CLOCKS = (GAP_W + 1)'(NUM_PHASE);
  localparam logic [GAP_W-1:0] BURST_CLOCKS = GAP_W'(4);

  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] place_act_hit;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] place_rdwr_hit;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] place_wr_hit;
  logic [NUM_PHASE-1:0] place_rd_any_hit;
  logic [NUM_PHASE-1:0] place_act_any_hit;

  logic [GAP_W-1:0] gap_rrd_s;
  logic [GAP_W-1:0] gap_rrd_l;
  logic [GAP_W-1:0] gap_faw;
  logic [GAP_W-1:0] gap_ccd_s;
  logic [GAP_W-1:0] gap_ccd_l;
  logic [GAP_W-1:0] gap_wtr_s;
  logic [GAP_W-1:0] gap_wtr_l;
  logic [GAP_W-1:0] gap_rtw;

  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rrd_l_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rrd_s_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] ccd_l_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] ccd_s_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] wtr_l_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] wtr_s_ok_d;
  logic [NUM_PHASE-1:0] rtw_ok_d;
  logic [NUM_PHASE-1:0] faw_ok_d;

  logic [NUM_FAW-1:0][GAP_W-1:0] faw_remain_q;
  logic [NUM_FAW-1:0][GAP_W-1:0] faw_remain_d;
  logic [NUM_FAW-1:0][GAP_W-1:0] faw_remain_step;
  logic [NUM_PHASE-1:0][GAP_W-1:0] faw_remain_load;
  logic faw_remain_en;

  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] act_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rd_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] wr_ok_d;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] act_ok_q;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] rd_ok_q;
  logic [NUM_BG_P-1:0][NUM_PHASE-1:0] wr_ok_q;

  function automatic logic [NUM_PHASE-1:0] phase_ok(input logic [GAP_W-1:0] remain);
    logic [NUM_PHASE-1:0] ok;
    for (int unsigned q = 0; q < NUM_PHASE; q++) begin
      ok[q] = (remain[GAP_W-1:PHASE_W] == '0) && (remain[PHASE_W-1:0] <= PHASE_W'(q));
    end
    return ok;
  endfunction

  function automatic logic [GAP_W-1:0] step_cycle(input logic [GAP_W-1:0] remain);
    return (remain[GAP_W-1:PHASE_W] != '0) ? remain - GAP_W'(NUM_PHASE) : '0;
  endfunction

  // decode this cycle's placement per bank group
  always_comb begin
    place_act_hit = '0;
    place_rdwr_hit = '0;
    place_wr_hit = '0;
    place_rd_any_hit = '0;
    place_act_any_hit = '0;
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic is_act;
      logic is_rd;
      logic is_wr;
      is_act = arb_rank_place[p].valid && (arb_rank_place[p].cmd == CMD_ACT);
      is_rd = arb_rank_place[p].valid && (arb_rank_place[p].cmd == CMD_RD);
      is_wr = arb_rank_place[p].valid && (arb_rank_place[p].cmd == CMD_WR);
      place_rd_any_hit[p] = is_rd;
      place_act_any_hit[p] = is_act;
      for (int unsigned g = 0; g < NUM_BG_P; g++) begin
        if (arb_rank_place[p].bank[BANK_W-1:BA_W] == BG_W'(g)) begin
          place_act_hit[g][p]  = is_act;
          place_rdwr_hit[g][p] = is_rd || is_wr;
          place_wr_hit[g][p]   = is_wr;
        end
      end
    end
  end

  // widen the gaps, write-to-read counted from the end of the burst
  assign gap_rrd_s = GAP_W'(cfg_timing.t_rrd_s);
  assign gap_rrd_l = GAP_W'(cfg_timing.t_rrd_l);
  assign gap_faw   = GAP_W'(cfg_timing.t_faw);
  assign gap_ccd_s = GAP_W'(cfg_timing.t_ccd_s);
  assign gap_ccd_l = GAP_W'(cfg_timing.t_ccd_l);
  assign gap_wtr_s = GAP_W'(cfg_timing.cwl) + BURST_CLOCKS + GAP_W'(cfg_timing.t_wtr_s);
  assign gap_wtr_l = GAP_W'(cfg_timing.cwl) + BURST_CLOCKS + GAP_W'(cfg_timing.t_wtr_l);
  assign gap_rtw   = GAP_W'(cfg_timing.t_rtw);

  // count gaps per bank group
  for (genvar g = 0; g < NUM_BG_P; g++) begin : g_group
    bfy_arb_gap_timer #(
        .GAP_W(GAP_W)
    ) u_rrd_l (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_gap      (gap_rrd_l),
        .place_gap_hit(place_act_hit[g]),
        .gap_rank_ok_d(rrd_l_ok_d[g])
    );

    bfy_arb_gap_timer #(
        .GAP_W(GAP_W)
    ) u_rrd_s (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_gap      (gap_rrd_s),
        .place_gap_hit(place_act_hit[g]),
        .gap_rank_ok_d(rrd_s_ok_d[g])
    );

    bfy_arb_gap_timer #(
        .GAP_W(GAP_W)
    ) u_ccd_l (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_gap      (gap_ccd_l),
        .place_gap_hit(place_rdwr_hit[g]),
        .gap_rank_ok_d(ccd_l_ok_d[g])
    );

    bfy_arb_gap_timer #(
        .GAP_W(GAP_W)
    ) u_ccd_s (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_gap      (gap_ccd_s),
        .place_gap_hit(place_rdwr_hit[g]),
        .gap_rank_ok_d(ccd_s_ok_d[g])
    );

    bfy_arb_gap_timer #(
        .GAP_W(GAP_W)
    ) u_wtr_l (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_gap      (gap_wtr_l),
        .place_gap_hit(place_wr_hit[g]),
        .gap_rank_ok_d(wtr_l_ok_d[g])
    );

    bfy_arb_gap_timer #(
        .GAP_W(GAP_W)
    ) u_wtr_s (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg_gap      (gap_wtr_s),
        .place_gap_hit(place_wr_hit[g]),
        .gap_rank_ok_d(wtr_s_ok_d[g])
    );
  end

  // count read-to-write turnaround rank wide
  bfy_arb_gap_timer #(
      .GAP_W(GAP_W)
  ) u_rtw (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_gap      (gap_rtw),
      .place_gap_hit(place_rd_any_hit),
      .gap_rank_ok_d(rtw_ok_d)
  );

  // step the four-activate window, newest ACT in entry 0
  always_comb begin
    for (int unsigned p = 0; p < NUM_PHASE; p++) begin
      logic [GAP_W:0] reach;
      reach = {1'b0, gap_faw} + (GAP_W + 1)'(p);
      faw_remain_load[p] = (reach >= CYCLE_CLOCKS) ? GAP_W'(reach - CYCLE_CLOCKS) : '0;
    end
    for (int unsigned k = 0; k < NUM_FAW; k++) begin
      faw_remain_step[k] = step_cycle(faw_remain_q[k]);
    end
  end

  // shift on an ACT, the fourth-last sets the window
  always_comb begin
    if (place_act_any_hit == '0) begin
      faw_remain_d = faw_remain_step;
      faw_ok_d = phase_ok(faw_remain_step[NUM_FAW-1]);
    end else begin
      faw_remain_d[0] = '0;
      for (int unsigned p = 0; p < NUM_PHASE; p++) begin
        if (place_act_any_hit[p]) begin
          faw_remain_d[0] = faw_remain_d[0] | faw_remain_load[p];
        end
      end
      for (int unsigned k = 1; k < NUM_FAW; k++) begin
        faw_remain_d[k] = faw_remain_step[k-1];
      end
      faw_ok_d = phase_ok(faw_remain_step[NUM_FAW-2]);
    end
  end

  assign faw_remain_en = (place_act_any_hit != '0) || (faw_remain_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_remain_q <= '0;
    end else if (faw_remain_en) begin
      faw_remain_q <= faw_remain_d;
    end
  end

  // combine own-group and other-group gaps
  always_comb begin
    for (int unsigned g = 0; g < NUM_BG_P; g++) begin
      act_ok_d[g] = rrd_l_ok_d[g] & faw_ok_d;
      rd_ok_d[g]  = ccd_l_ok_d[g] & wtr_l_ok_d[g];
      wr_ok_d[g]  = ccd_l_ok_d[g] & rtw_ok_d;
      for (int unsigned other = 0; other < NUM_BG_P; other++) begin
        if (other != g) begin
          act_ok_d[g] = act_ok_d[g] & rrd_s_ok_d[other];
          rd_ok_d[g]  = rd_ok_d[g] & ccd_s_ok_d[other] & wtr_s_ok_d[other];
          wr_ok_d[g]  = wr_ok_d[g] & ccd_s_ok_d[other];
        end
      end
    end
  end

  // register the vectors for the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ok_q <= '1;
      rd_ok_q  <= '1;
      wr_ok_q  <= '1;
    end else begin
      act_ok_q <= act_ok_d;
      rd_ok_q  <= rd_ok_d;
      wr_ok_q  <= wr_ok_d;
    end
  end

  assign rank_arb_act_ok = act_ok_q;
  assign rank_arb_rd_ok  = rd_ok_q;
  assign rank_arb_wr_ok  = wr_ok_q;

endmodule
