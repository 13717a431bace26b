// Latency monitor

module bfy_lat_mon
  import bfy_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  bfy_start_t [    NUM_REQ-1:0]                            sched_mon_start,
    input  logic       [    NUM_REQ-1:0]                            wdp_mon_wr_done,
    input  logic       [    NUM_REQ-1:0]                            rdp_mon_rd_done,
    input  logic       [    NUM_REQ-1:0][ NUM_CLASS-1:0][LAT_W-1:0] cfg_bound,
    input  logic                                                    cfg_mon_en,
    input  logic                                                    regs_mon_clear,
    input  logic                                                    sched_mon_ref_done,
    input  logic       [REF_DELAY_W-1:0]                            sched_mon_ref_delay,
    input  logic       [REF_DELAY_W-1:0]                            cfg_ref_limit,
    output logic       [    NUM_REQ-1:0][ NUM_CLASS-1:0][LAT_W-1:0] mon_regs_maxlat,
    output logic       [    NUM_REQ-1:0][VIOL_CNT_W-1:0]            mon_regs_viol_cnt,
    output logic       [    NUM_REQ-1:0]                            mon_regs_viol_set,
    output logic       [REF_DELAY_W-1:0]                            mon_regs_ref_max,
    output logic                                                    mon_regs_ref_late
);

  localparam int unsigned NUM_DIR = 2;
  localparam int unsigned DIR_RD = 0;
  localparam int unsigned DIR_WR = 1;

  // One bit above the bound width, so an age over the largest bound is seen.
  localparam int unsigned AGE_W = LAT_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // The oldest access of a direction sits in its head register and the
  // younger ones in the FIFO. A port keeps at most 8 read and 8 write lines
  // in flight, because each holds a line of its return or write buffer.
  localparam int unsigned MON_DEPTH = PORT_RBUF_LINES;
  localparam int unsigned MON_COUNT_W = $clog2(MON_DEPTH + 1);
  localparam int unsigned MON_PTR_W = $clog2(MON_DEPTH);

  // A waiting start counts the toggles of stamp bit 15, up to 3. Three mean
  // an age of at least 65,540 cycles, over every bound, and fewer mean at
  // most 98,306, which the 17-bit stamp difference still gives exactly.
  localparam int unsigned TICK_BIT = AGE_W - 2;
  localparam logic [1:0] TICKS_OLD = 2'd3;

  typedef struct packed {
    logic             closed;
    logic [AGE_W-1:0] stamp;
    logic [1:0]       ticks;
  } mon_entry_t;

  logic       [      AGE_W-1:0]                                  stamp_q;
  logic                                                          stamp_tick;

  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  start_valid;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  done_valid;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_pop;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_from_start;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_load;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_valid_d;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_valid_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_closed_d;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_closed_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_counted_d;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_counted_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][      AGE_W-1:0] head_age_d;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][      AGE_W-1:0] head_age_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][      LAT_W-1:0] head_bound;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_over;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  head_first_over;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  start_over;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  viol_hit_q;

  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_push;
  mon_entry_t [    NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_in;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_valid;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_pop;
  mon_entry_t [    NUM_REQ-1:0][   NUM_DIR-1:0]                  fifo_head;
  mon_entry_t [    NUM_REQ-1:0][   NUM_DIR-1:0][  MON_DEPTH-1:0] fifo_entry;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][  MON_PTR_W-1:0] fifo_wr_ptr_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][  MON_PTR_W-1:0] fifo_rd_ptr_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][MON_COUNT_W-1:0] fifo_count_q;

  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  done_valid_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0]                  done_closed_q;
  logic       [    NUM_REQ-1:0][   NUM_DIR-1:0][      LAT_W-1:0] done_lat_q;

  logic       [    NUM_REQ-1:0][ NUM_CLASS-1:0][      LAT_W-1:0] maxlat_d;
  logic       [    NUM_REQ-1:0][ NUM_CLASS-1:0][      LAT_W-1:0] maxlat_q;
  logic       [    NUM_REQ-1:0][VIOL_CNT_W-1:0]                  viol_cnt_d;
  logic       [    NUM_REQ-1:0][VIOL_CNT_W-1:0]                  viol_cnt_q;
  logic       [REF_DELAY_W-1:0]                                  ref_max_d;
  logic       [REF_DELAY_W-1:0]                                  ref_max_q;
  logic                                                          ref_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  assign stamp_tick = (stamp_q[TICK_BIT-1:0] == '1);

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    for (genvar d = 0; d < NUM_DIR; d++) begin : g_dir

      // split starts and completions by direction
      assign start_valid[r][d] = sched_mon_start[r].valid
          && (sched_mon_start[r].acc_class[1] == (d == DIR_WR));
      if (d == DIR_WR) begin : g_wr_done
        assign done_valid[r][d] = wdp_mon_wr_done[r];
      end else begin : g_rd_done
        assign done_valid[r][d] = rdp_mon_rd_done[r];
      end

      // The scheduler registers its start event, so a start seen here happened
      // in the cycle before. A start goes straight to the head register when
      // the head is free by the next cycle and nothing older waits in the FIFO.
      assign head_pop[r][d] = done_valid[r][d] && head_valid_q[r][d];
      assign fifo_pop[r][d] = head_pop[r][d] && fifo_valid[r][d];
      assign head_from_start[r][d] = start_valid[r][d]
          && (!head_valid_q[r][d] || (head_pop[r][d] && !fifo_valid[r][d]));
      assign head_load[r][d] = head_from_start[r][d] || fifo_pop[r][d];
      assign fifo_push[r][d] = start_valid[r][d] && !head_from_start[r][d];
      assign fifo_in[r][d] = '{closed: sched_mon_start[r].acc_class[0], stamp: stamp_q - 1'b1, ticks: '0};

      // queue the younger starts
      assign fifo_valid[r][d] = (fifo_count_q[r][d] != '0);
      assign fifo_head[r][d] = fifo_entry[r][d][fifo_rd_ptr_q[r][d]];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_wr_ptr_q[r][d] <= '0;
          fifo_rd_ptr_q[r][d] <= '0;
          fifo_count_q[r][d]  <= '0;
        end else begin
          if (fifo_push[r][d]) begin
            fifo_wr_ptr_q[r][d] <= (fifo_wr_ptr_q[r][d] == MON_PTR_W'(MON_DEPTH - 1)) ? '0
                : fifo_wr_ptr_q[r][d] + 1'b1;
          end
          if (fifo_pop[r][d]) begin
            fifo_rd_ptr_q[r][d] <= (fifo_rd_ptr_q[r][d] == MON_PTR_W'(MON_DEPTH - 1)) ? '0
                : fifo_rd_ptr_q[r][d] + 1'b1;
          end
          if (fifo_push[r][d] != fifo_pop[r][d]) begin
            fifo_count_q[r][d] <= fifo_push[r][d] ? fifo_count_q[r][d] + 1'b1 : fifo_count_q[r][d] - 1'b1;
          end
        end
      end

      // store starts and age their tick counts
      for (genvar slot = 0; slot < MON_DEPTH; slot++) begin : g_slot
        localparam logic [MON_PTR_W-1:0] SLOT_PTR = MON_PTR_W'(slot);
        mon_entry_t entry_q;

        always_ff @(posedge clk) begin
          if (fifo_push[r][d] && (fifo_wr_ptr_q[r][d] == SLOT_PTR)) begin
            entry_q <= fifo_in[r][d];
          end else if (stamp_tick && (entry_q.ticks != TICKS_OLD)) begin
            entry_q.ticks <= entry_q.ticks + 1'b1;
          end
        end

        assign fifo_entry[r][d][slot] = entry_q;
      end : g_slot

      // advance the head and its age
      always_comb begin
        head_valid_d[r][d]   = head_load[r][d] || (head_valid_q[r][d] && !head_pop[r][d]);
        head_closed_d[r][d]  = head_closed_q[r][d];
        head_counted_d[r][d] = head_counted_q[r][d] || head_over[r][d];
        if (head_age_q[r][d] != AGE_MAX) begin
          head_age_d[r][d] = head_age_q[r][d] + 1'b1;
        end else begin
          head_age_d[r][d] = head_age_q[r][d];
        end
        if (fifo_pop[r][d]) begin
          head_closed_d[r][d]  = fifo_head[r][d].closed;
          head_counted_d[r][d] = 1'b0;
          if (fifo_head[r][d].ticks == TICKS_OLD) begin
            head_age_d[r][d] = AGE_MAX;
          end else begin
            head_age_d[r][d] = stamp_q - fifo_head[r][d].stamp + 1'b1;
          end
        end else if (head_from_start[r][d]) begin
          head_closed_d[r][d]  = sched_mon_start[r].acc_class[0];
          head_counted_d[r][d] = start_over[r][d];
          head_age_d[r][d]     = AGE_W'(2);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_q[r][d]   <= 1'b0;
          head_closed_q[r][d]  <= 1'b0;
          head_counted_q[r][d] <= 1'b0;
          head_age_q[r][d]     <= '0;
        end else begin
          head_valid_q[r][d] <= head_valid_d[r][d];
          if (head_valid_d[r][d]) begin
            head_closed_q[r][d]  <= head_closed_d[r][d];
            head_counted_q[r][d] <= head_counted_d[r][d];
            head_age_q[r][d]     <= head_age_d[r][d];
          end
        end
      end

      // compare the head age with its class bound
      assign head_bound[r][d] = cfg_bound[r][{d==DIR_WR, head_closed_q[r][d]}];
      assign head_over[r][d] = head_valid_q[r][d] && (head_age_q[r][d] > AGE_W'(head_bound[r][d]));
      assign head_first_over[r][d] = head_over[r][d] && !head_counted_q[r][d];

      // An access seen with no older one left has age 1 now and is compared
      // here, because it reaches the head register only in the next cycle.
      assign start_over[r][d] = start_valid[r][d] && !head_valid_q[r][d]
          && (cfg_bound[r][{d == DIR_WR, sched_mon_start[r].acc_class[0]}] == '0);

      // register violations and completions
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          viol_hit_q[r][d]    <= 1'b0;
          done_valid_q[r][d]  <= 1'b0;
          done_closed_q[r][d] <= 1'b0;
          done_lat_q[r][d]    <= '0;
        end else begin
          viol_hit_q[r][d]   <= (head_first_over[r][d] || start_over[r][d]) && cfg_mon_en;
          done_valid_q[r][d] <= head_pop[r][d];
          if (head_pop[r][d]) begin
            done_closed_q[r][d] <= head_closed_q[r][d];
            if (head_age_q[r][d][AGE_W-1:LAT_W] != '0) begin
              done_lat_q[r][d] <= '1;
            end else begin
              done_lat_q[r][d] <= head_age_q[r][d][LAT_W-1:0];
            end
          end
        end
      end

    end : g_dir

    // Raise the class maximum. A clear takes effect first, so an update in
    // the same cycle is kept.
    always_comb begin
      for (int unsigned k = 0; k < NUM_CLASS; k++) begin
        logic dir;
        logic closed;
        dir            = k[1];
        closed         = k[0];
        maxlat_d[r][k] = regs_mon_clear ? '0 : maxlat_q[r][k];
        if (done_valid_q[r][dir] && (done_closed_q[r][dir] == closed)
            && (done_lat_q[r][dir] > maxlat_d[r][k])) begin
          maxlat_d[r][k] = done_lat_q[r][dir];
        end
      end
    end

    // count violations, saturating
    always_comb begin
      logic [VIOL_CNT_W:0] sum;
      sum = {1'b0, regs_mon_clear ? '0 : viol_cnt_q[r]} + (VIOL_CNT_W + 1)'(viol_hit_q[r][DIR_RD])
          + (VIOL_CNT_W + 1)'(viol_hit_q[r][DIR_WR]);
      viol_cnt_d[r] = sum[VIOL_CNT_W] ? '1 : sum[VIOL_CNT_W-1:0];
    end

  end : g_req

  // track the due-to-REF delay
  always_comb begin
    ref_max_d = regs_mon_clear ? '0 : ref_max_q;
    if (sched_mon_ref_done && (sched_mon_ref_delay > ref_max_d)) begin
      ref_max_d = sched_mon_ref_delay;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maxlat_q   <= '0;
      viol_cnt_q <= '0;
      ref_max_q  <= '0;
      ref_late_q <= 1'b0;
    end else begin
      maxlat_q   <= maxlat_d;
      viol_cnt_q <= viol_cnt_d;
      ref_max_q  <= ref_max_d;
      ref_late_q <= sched_mon_ref_done && (sched_mon_ref_delay > cfg_ref_limit);
    end
  end

  assign mon_regs_maxlat   = maxlat_q;
  assign mon_regs_viol_cnt = viol_cnt_q;
  assign mon_regs_ref_max  = ref_max_q;
  assign mon_regs_ref_late = ref_late_q;

  // The register file keeps VIOL, so pass the hit straight on to set it in the cycle the count rises.
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_viol_set
    assign mon_regs_viol_set[r] = |viol_hit_q[r];
  end

endmodule
