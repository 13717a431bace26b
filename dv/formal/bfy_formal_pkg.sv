// Scheduler proof settings

package bfy_formal_pkg;

  import bfy_pkg::*;

  // proof size
  localparam int unsigned FORMAL_NUM_REQ = 2;
  localparam int unsigned FORMAL_NUM_BG = 2;
  localparam int unsigned FORMAL_BANKS_PER_BG = 2;

  // Both requestors own a bank in each bank group: requestor 0 banks 0 and 4,
  // requestor 1 banks 1 and 5.
  localparam logic [FORMAL_NUM_REQ-1:0][NUM_BANK-1:0] SHARED_PARTITION = '{16'h0022, 16'h0011};

  // Proof-size timing, not a speed bin. tRRD_S and tCCD_S sit at their smallest
  // legal value, tFAW binds with two requestors, and tREFI / 4 cycles is longer
  // than every progress bound.
  localparam bfy_timing_t FORMAL_TIMING = '{
      cl: 8'd5,
      cwl: 8'd5,
      t_rcd: 8'd3,
      t_rp: 8'd3,
      t_ras: 8'd8,
      t_rc: 8'd11,
      t_rrd_s: 8'd4,
      t_rrd_l: 8'd5,
      t_faw: 8'd20,
      t_ccd_s: 8'd4,
      t_ccd_l: 8'd5,
      t_wtr_s: 8'd2,
      t_wtr_l: 8'd3,
      t_wr: 8'd3,
      t_rtp: 8'd3,
      t_rtw: 8'd6,
      t_mrd: 8'd4,
      t_mod: 8'd6,
      t_rfc: 11'd12,
      t_refi: 16'd1300,
      t_xpr: 11'd6,
      t_zqinit: 11'd8,
      t_dllk: 11'd8,
      t_reset_cyc: 20'd1,
      t_cke_cyc: 20'd1
  };

  // Harness marks stop ageing once the longest gap has run out from any phase.
  // Only the bank and rank gaps are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned longest_gap(input bfy_timing_t timing);
    int unsigned burst_end;
    int unsigned gaps[15];
    int unsigned longest;
    burst_end = 32'(timing.cwl) + NUM_PHASE;
    gaps = '{
        32'(timing.t_rcd),
        32'(timing.t_rp),
        32'(timing.t_ras),
        32'(timing.t_rc),
        32'(timing.t_rrd_s),
        32'(timing.t_rrd_l),
        32'(timing.t_faw),
        32'(timing.t_ccd_s),
        32'(timing.t_ccd_l),
        burst_end + 32'(timing.t_wtr_s),
        burst_end + 32'(timing.t_wtr_l),
        burst_end + 32'(timing.t_wr),
        32'(timing.t_rtp),
        32'(timing.t_rtw),
        32'(timing.t_rfc)
    };
    longest = 0;
    foreach (gaps[i]) begin
      if (gaps[i] > longest) begin
        longest = gaps[i];
      end
    end
    return longest;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned MARK_CYCLES = (longest_gap(
      FORMAL_TIMING
  ) + 2 * NUM_PHASE - 2) / NUM_PHASE;

  // cycles a command waits in the FIFO, a requestor with an access waits for its
  // next entry, and a refresh stays pending
  localparam int unsigned FIFO_BOUND = 8;
  localparam int unsigned ENTER_BOUND = 4;
  localparam int unsigned REFRESH_BOUND = 24;

  // Non-pending cycles between two own commands of a requestor, then the cycles
  // from the start of an access to its RD or WR (at most five steps and one
  // refresh), and from its entry into the generator (behind two older accesses).
  localparam int unsigned STEP_BOUND = ENTER_BOUND + FIFO_BOUND + 3;
  localparam int unsigned SERVICE_BOUND = REFRESH_BOUND + 1 + 5 * STEP_BOUND;
  localparam int unsigned ENTRY_BOUND = 3 * SERVICE_BOUND;

endpackage
