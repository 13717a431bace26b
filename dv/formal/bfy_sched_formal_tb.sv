// Scheduler proof properties in simulation

module bfy_sched_formal_tb;

  import bfy_pkg::*;
  import bfy_formal_pkg::*;

  localparam int unsigned NUM_REQ_P = FORMAL_NUM_REQ;
  localparam int unsigned PROGRESS_EVERY = 5000;
  localparam int unsigned STALL_LIMIT = 4 * ENTRY_BOUND;

  logic clk;
  logic rst_n;
  logic init_start;
  logic dfi_init_complete;

  logic [NUM_REQ_P-1:0] acc_valid;
  bfy_access_t [NUM_REQ_P-1:0] acc;
  logic [NUM_REQ_P-1:0] acc_ready;
  logic [NUM_REQ_P-1:0][NUM_BANK-1:0] part;

  logic init_done;

  // scheduler outputs that only its checkers read
  /* verilator lint_off UNUSEDSIGNAL */
  logic init_busy;
  logic reseq_busy;
  logic ref_pending;
  logic ref_done;
  logic [REF_DELAY_W-1:0] ref_delay;
  logic sched_idle;
  bfy_issue_t [NUM_PHASE-1:0] issue;
  bfy_start_t [NUM_REQ_P-1:0] mon_start;
  logic [NUM_PHASE-1:0][DFI_ADDR_W-1:0] dfi_address;
  logic [NUM_PHASE-1:0][BA_W-1:0] dfi_bank;
  logic [NUM_PHASE-1:0][BG_W-1:0] dfi_bg;
  logic [NUM_PHASE-1:0] dfi_act_n;
  logic [NUM_PHASE-1:0] dfi_cs_n;
  logic [NUM_PHASE-1:0] dfi_cke;
  logic [NUM_PHASE-1:0] dfi_odt;
  logic [NUM_PHASE-1:0] dfi_reset_n;
  logic dfi_train_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dfi_init_start;

  bfy_sched #(
      .NUM_REQ_P     (FORMAL_NUM_REQ),
      .NUM_BG_P      (FORMAL_NUM_BG),
      .BANKS_PER_BG_P(FORMAL_BANKS_PER_BG)
  ) u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_timing             (FORMAL_TIMING),
      .cfg_mr                 (MR_RESET),
      .cfg_part               (part),
      .cfg_train_en           (1'b0),
      .regs_sched_init_start  (init_start),
      .regs_sched_reseq_start (1'b0),
      .regs_sched_reseq_mrs   (1'b0),
      .sched_regs_init_done   (init_done),
      .sched_regs_init_busy   (init_busy),
      .sched_regs_reseq_busy  (reseq_busy),
      .sched_regs_ref_pending (ref_pending),
      .sched_mon_ref_done     (ref_done),
      .sched_mon_ref_delay    (ref_delay),
      .sched_regs_idle        (sched_idle),
      .port_sched_acc_valid   (acc_valid),
      .port_sched_acc         (acc),
      .sched_port_acc_ready   (acc_ready),
      .sched_issue            (issue),
      .sched_mon_start        (mon_start),
      .dfi_address            (dfi_address),
      .dfi_bank               (dfi_bank),
      .dfi_bg                 (dfi_bg),
      .dfi_act_n              (dfi_act_n),
      .dfi_cs_n               (dfi_cs_n),
      .dfi_cke                (dfi_cke),
      .dfi_odt                (dfi_odt),
      .dfi_reset_n            (dfi_reset_n),
      .dfi_init_start         (dfi_init_start),
      .dfi_init_complete      (dfi_init_complete),
      .dfi_train_start        (dfi_train_start),
      .dfi_train_done         (1'b0)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // run settings
  int unsigned seed;
  int unsigned cycles;
  int unsigned part_choice;
  int unsigned load;
  int unsigned rows;
  int unsigned write_share;

  // counts for the closing check
  int unsigned cycle;
  int unsigned accepted[NUM_REQ_P];
  int unsigned columns[NUM_REQ_P];
  int unsigned writes[NUM_REQ_P];
  int unsigned activates;
  int unsigned precharges;
  int unsigned refreshes;
  int unsigned stall;
  int unsigned accept_cycle[NUM_REQ_P][$];
  int unsigned longest[NUM_REQ_P];
  int unsigned longest_fifo;
  int unsigned longest_idle;
  int unsigned longest_pending;
  int unsigned longest_service;

  // the banks a requestor owns, in code order
  function automatic logic [BANK_W-1:0] owned_bank(input int unsigned r, input int unsigned pick);
    int unsigned seen;
    seen = 0;
    for (int unsigned b = 0; b < NUM_BANK; b++) begin
      if (part[r][b]) begin
        if (seen == pick) begin
          return BANK_W'(b);
        end
        seen++;
      end
    end
    return '0;
  endfunction

  function automatic int unsigned owned_count(input int unsigned r);
    int unsigned count;
    count = 0;
    for (int unsigned b = 0; b < NUM_BANK; b++) begin
      count += 32'(part[r][b]);
    end
    return count;
  endfunction

  // Two partitions: one bank group per requestor, or the shared one of the proofs,
  // so the short and long rank gaps meet across requestors.
  task automatic choose_partition();
    part = '0;
    if (part_choice == 0) begin
      part[0][4'h0] = 1'b1;
      part[0][4'h1] = 1'b1;
      part[1][4'h4] = 1'b1;
      part[1][4'h5] = 1'b1;
    end else begin
      part = SHARED_PARTITION;
    end
  endtask

  function automatic bfy_access_t random_access(input int unsigned r);
    bfy_access_t next;
    next.write = ($urandom_range(99) < write_share);
    next.bank = owned_bank(r, $urandom_range(owned_count(r) - 1));
    next.row = ROW_W'($urandom_range(rows - 1));
    next.col = COL_BURST_W'($urandom);
    next.buf_idx = BUF_IDX_W'($urandom);
    return next;
  endfunction

  // reset, then initialization the way the register file starts it
  initial begin
    rst_n = 1'b0;
    init_start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("part=%d", part_choice)) begin
      part_choice = 0;
    end
    if (!$value$plusargs("load=%d", load)) begin
      load = 60;
    end
    if (!$value$plusargs("rows=%d", rows)) begin
      rows = 3;
    end
    if (!$value$plusargs("writes=%d", write_share)) begin
      write_share = 30;
    end
    void'($urandom(seed));
    choose_partition();
    $display("formal-sim: seed %0d, %0d cycles, partition %0d, load %0d%%, %0d rows, %0d%% writes",
             seed, cycles, part_choice, load, rows, write_share);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
  end

  // the PHY answers the init handshake after a few cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      dfi_init_complete <= 1'b0;
    end else if (dfi_init_start && ($urandom_range(3) == 0)) begin
      dfi_init_complete <= 1'b1;
    end
  end

  // offer accesses once initialization is done, and hold each until taken
  always @(posedge clk) begin
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      if (!rst_n || !init_done) begin
        acc_valid[r] <= 1'b0;
        acc[r] <= '0;
      end else if (!acc_valid[r] || acc_ready[r]) begin
        acc_valid[r] <= ($urandom_range(99) < load);
        acc[r] <= random_access(r);
      end
    end
  end

  // count traffic and report progress
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      stall <= 0;
      activates <= 0;
      precharges <= 0;
      refreshes <= 0;
      longest_fifo <= 0;
      longest_idle <= 0;
      longest_pending <= 0;
      longest_service <= 0;
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        accepted[r] <= 0;
        columns[r]  <= 0;
        writes[r]   <= 0;
        longest[r]  <= 0;
        accept_cycle[r].delete();
      end
    end else begin
      logic any_column;
      any_column = 1'b0;
      cycle <= cycle + 1;

      // longest step waits, as the proof checker counts them
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        if (32'(u_sched.u_bfy_sched_formal_sva.fifo_wait_q[r]) > longest_fifo) begin
          longest_fifo <= 32'(u_sched.u_bfy_sched_formal_sva.fifo_wait_q[r]);
        end
        if (32'(u_sched.u_bfy_sched_formal_sva.service_q[r]) > longest_service) begin
          longest_service <= 32'(u_sched.u_bfy_sched_formal_sva.service_q[r]);
        end
        if (32'(u_sched.u_bfy_sched_formal_sva.idle_q[r]) > longest_idle) begin
          longest_idle <= 32'(u_sched.u_bfy_sched_formal_sva.idle_q[r]);
        end
      end
      if (32'(u_sched.u_bfy_sched_formal_sva.pending_q) > longest_pending) begin
        longest_pending <= 32'(u_sched.u_bfy_sched_formal_sva.pending_q);
      end
      for (int unsigned p = 0; p < NUM_PHASE; p++) begin
        if (issue[p].valid) begin
          case (issue[p].cmd)
            CMD_ACT: activates <= activates + 1;
            CMD_PRE: precharges <= precharges + 1;
            CMD_REF: refreshes <= refreshes + 1;
            default: begin
            end
          endcase
        end
      end
      for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
        logic wr_on_dfi;
        logic column_on_dfi;
        wr_on_dfi = 1'b0;
        column_on_dfi = 1'b0;
        for (int unsigned p = 0; p < NUM_PHASE; p++) begin
          if (issue[p].valid && (32'(issue[p].req) == r)
              && ((issue[p].cmd == CMD_RD) || (issue[p].cmd == CMD_WR))) begin
            column_on_dfi = 1'b1;
            wr_on_dfi = (issue[p].cmd == CMD_WR);
          end
        end
        any_column = any_column || column_on_dfi;
        if (column_on_dfi && (accept_cycle[r].size() != 0)) begin
          int unsigned latency;
          latency = cycle - accept_cycle[r].pop_front();
          if (latency > longest[r]) begin
            longest[r] <= latency;
          end
        end
        if (acc_valid[r] && acc_ready[r]) begin
          accepted[r] <= accepted[r] + 1;
          accept_cycle[r].push_back(cycle);
        end
        if (column_on_dfi) begin
          columns[r] <= columns[r] + 1;
        end
        if (wr_on_dfi) begin
          writes[r] <= writes[r] + 1;
        end
      end
      if (any_column || sched_idle) begin
        stall <= 0;
      end else begin
        stall <= stall + 1;
      end
      if ((cycle % PROGRESS_EVERY) == 0) begin
        $display("formal-sim: cycle %0d, accepted %0d/%0d, RD+WR %0d/%0d, REF %0d", cycle,
                 accepted[0], accepted[1], columns[0], columns[1], refreshes);
      end
    end
  end

  // closing checks on the counts
  task automatic close_run();
    int unsigned errors;
    errors = 0;
    for (int unsigned r = 0; r < NUM_REQ_P; r++) begin
      if (columns[r] == 0 || writes[r] == 0) begin
        $display("formal-sim: requestor %0d issued %0d RD+WR, %0d WR", r, columns[r], writes[r]);
        errors++;
      end
      if (accepted[r] < columns[r] || accepted[r] > columns[r] + 3) begin
        $display("formal-sim: requestor %0d accepted %0d and issued %0d RD+WR", r, accepted[r],
                 columns[r]);
        errors++;
      end
    end
    if (activates == 0 || precharges == 0 || refreshes == 0) begin
      $display("formal-sim: %0d ACT, %0d PRE, %0d REF", activates, precharges, refreshes);
      errors++;
    end
    if (errors != 0) begin
      $display("formal-sim: FAILED");
      $fatal(1);
    end
    $display("formal-sim: passed, %0d cycles, %0d ACT, %0d PRE, %0d REF, RD+WR %0d/%0d", cycle,
             activates, precharges, refreshes, columns[0], columns[1]);
    $display("formal-sim: longest entry to RD or WR %0d/%0d cycles, bound %0d", longest[0],
             longest[1], ENTRY_BOUND);
    $display("formal-sim: longest service %0d, FIFO wait %0d, entry wait %0d, %s %0d cycles",
             longest_service, longest_fifo, longest_idle, "refresh pending", longest_pending);
    $finish;
  endtask

  // cycle watchdog and end of run
  always @(posedge clk) begin
    if (rst_n && (stall > STALL_LIMIT)) begin
      $display("formal-sim: FAILED, no RD or WR for %0d cycles with accesses held", stall);
      $fatal(1);
    end
    if (rst_n && (cycle == cycles)) begin
      close_run();
    end
  end

endmodule
