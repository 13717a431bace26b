// Port address mapper

module bfy_addr_map
  import bfy_pkg::*;
#(
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [   NUM_BANK-1:0] cfg_part_mask,
    output logic        [ AXI_ADDR_W-1:0] map_front_limit,
    output logic                          map_front_none,
    input  logic                          str_map_valid,
    input  logic                          str_map_write,
    input  logic        [LINE_ADDR_W-1:0] str_map_line_addr,
    input  logic        [  BUF_IDX_W-1:0] str_map_buf_idx,
    output logic                          map_str_ready,
    output logic                          port_sched_acc_valid,
    output bfy_access_t                   port_sched_acc,
    input  logic                          sched_port_acc_ready
);

  localparam int unsigned COUNT_W = $clog2(NUM_BANK + 1);
  localparam int unsigned SHIFT_W = $clog2(BANK_W + 1);
  localparam int unsigned BANK_SPACE_W = AXI_ADDR_W - BANK_W;

  // bank table, rebuilt from the partition mask
  logic [NUM_BANK-1:0][BANK_W-1:0] table_d;
  logic [NUM_BANK-1:0][BANK_W-1:0] table_q;
  logic [COUNT_W-1:0] owned;
  logic [SHIFT_W-1:0] shift_d;
  logic [SHIFT_W-1:0] shift_q;
  logic [AXI_ADDR_W-1:0] limit_d;
  logic [AXI_ADDR_W-1:0] limit_q;
  logic none_d;
  logic none_q;

  // mapped access
  logic [BANK_W-1:0] bank_index;
  logic [ROW_W-1:0] row;
  logic acc_valid_q;
  bfy_access_t acc_q;

  // number the owned banks in ascending order
  always_comb begin
    table_d = '0;
    owned   = '0;
    for (int unsigned b = 0; b < NUM_BANK; b++) begin
      if (cfg_part_mask[b]) begin
        table_d[owned[BANK_W-1:0]] = BANK_W'(b);
        owned = owned + 1'b1;
      end
    end

    // select bits and capacity, nothing in range without a legal count
    shift_d = '0;
    limit_d = '1;
    none_d  = 1'b0;
    case (int'(owned))
      1: begin
        shift_d = SHIFT_W'(0);
        limit_d = {{BANK_W{1'b1}}, {BANK_SPACE_W{1'b0}}};
      end
      2: begin
        shift_d = SHIFT_W'(1);
        limit_d = {{(BANK_W - 1) {1'b1}}, {(BANK_SPACE_W + 1) {1'b0}}};
      end
      4: begin
        shift_d = SHIFT_W'(2);
        limit_d = {{(BANK_W - 2) {1'b1}}, {(BANK_SPACE_W + 2) {1'b0}}};
      end
      8: begin
        shift_d = SHIFT_W'(3);
        limit_d = {{(BANK_W - 3) {1'b1}}, {(BANK_SPACE_W + 3) {1'b0}}};
      end
      16: begin
        shift_d = SHIFT_W'(4);
        limit_d = '0;
      end
      default: begin
        shift_d = '0;
        limit_d = '1;
        none_d  = 1'b1;
      end
    endcase
  end

  // The mask changes only while the port is drained, so the table follows
  // it every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
      shift_q <= '0;
      limit_q <= '1;
      none_q  <= 1'b1;
    end else begin
      table_q <= table_d;
      shift_q <= shift_d;
      limit_q <= limit_d;
      none_q  <= none_d;
    end
  end

  assign map_front_limit = limit_q;
  assign map_front_none  = none_q;

  // split the line address into column, bank index and row
  always_comb begin
    bank_index = '0;
    row = '0;
    case (int'(shift_q))
      1: begin
        bank_index = BANK_W'(str_map_line_addr[COL_BURST_W+:1]);
        row = str_map_line_addr[COL_BURST_W+1+:ROW_W];
      end
      2: begin
        bank_index = BANK_W'(str_map_line_addr[COL_BURST_W+:2]);
        row = str_map_line_addr[COL_BURST_W+2+:ROW_W];
      end
      3: begin
        bank_index = BANK_W'(str_map_line_addr[COL_BURST_W+:3]);
        row = str_map_line_addr[COL_BURST_W+3+:ROW_W];
      end
      4: begin
        bank_index = str_map_line_addr[COL_BURST_W+:4];
        row = str_map_line_addr[COL_BURST_W+4+:ROW_W];
      end
      default: begin
        bank_index = '0;
        row = str_map_line_addr[COL_BURST_W+:ROW_W];
      end
    endcase
  end

  // register the access toward the command generator
  assign map_str_ready = !acc_valid_q || sched_port_acc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_q       <= '0;
    end else if (map_str_ready) begin
      acc_valid_q <= str_map_valid;
      if (str_map_valid) begin
        acc_q <= '{
            write: str_map_write,
            bank: table_q[bank_index],
            row: row,
            col: str_map_line_addr[COL_BURST_W-1:0],
            buf_idx: str_map_buf_idx
        };
      end
    end
  end

  assign port_sched_acc_valid = acc_valid_q;
  assign port_sched_acc = acc_q;

endmodule
