// Butterfly-DMC shared definitions

package bfy_pkg;

  // rank geometry, 8 Gb x8 devices
  localparam int unsigned NUM_REQ = 8;
  localparam int unsigned REQ_W = $clog2(NUM_REQ);
  localparam int unsigned NUM_BG = 4;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BANKS_PER_BG = 4;
  localparam int unsigned BA_W = 2;
  localparam int unsigned NUM_BANK = NUM_BG * BANKS_PER_BG;
  localparam int unsigned BANK_W = BG_W + BA_W;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned COL_W = 10;
  localparam int unsigned COL_BURST_W = 7;

  // controller cycle against DRAM clock
  localparam int unsigned NUM_PHASE = 4;
  localparam int unsigned PHASE_W = 2;

  // AXI4 requestor ports
  localparam int unsigned AXI_ADDR_W = 33;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_ID_W_DEFAULT = 6;
  localparam int unsigned PORT_RD_OUTSTANDING = 8;
  localparam int unsigned PORT_WR_OUTSTANDING = 8;

  // 64-byte line, one BL8 column access
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned LINE_MASK_W = LINE_BYTES;
  localparam int unsigned LINE_OFFSET_W = $clog2(LINE_BYTES);
  localparam int unsigned BEATS_PER_LINE = LINE_W / AXI_DATA_W;
  localparam int unsigned PORT_RBUF_LINES = 8;
  localparam int unsigned PORT_WBUF_LINES = 8;
  localparam int unsigned BUF_IDX_W = 3;

  // DFI 1:4, DDR4
  localparam int unsigned DFI_ADDR_W = 18;
  localparam int unsigned DFI_DATA_W = 128;
  localparam int unsigned DFI_MASK_W = DFI_DATA_W / 8;
  localparam int unsigned MR_W = 14;
  localparam int unsigned NUM_MR = 7;

  // APB4 register port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // latency monitor
  localparam int unsigned NUM_CLASS = 4;
  localparam int unsigned LAT_W = 16;
  localparam int unsigned VIOL_CNT_W = 16;
  localparam int unsigned REF_DELAY_W = 16;

  // DRAM commands
  typedef enum logic [3:0] {
    CMD_NOP  = 4'd0,
    CMD_ACT  = 4'd1,
    CMD_RD   = 4'd2,
    CMD_WR   = 4'd3,
    CMD_PRE  = 4'd4,
    CMD_PREA = 4'd5,
    CMD_REF  = 4'd6,
    CMD_MRS  = 4'd7,
    CMD_ZQCL = 4'd8
  } bfy_cmd_e;

  // request classes, index = {write, closed}
  typedef enum logic [1:0] {
    CLASS_OPEN_RD   = 2'd0,
    CLASS_CLOSED_RD = 2'd1,
    CLASS_OPEN_WR   = 2'd2,
    CLASS_CLOSED_WR = 2'd3
  } bfy_class_e;

  // AXI burst and response codes
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;

  // timing parameters, DRAM clocks unless named _cyc
  localparam int unsigned T_SHORT_W = 8;
  localparam int unsigned T_LONG_W = 11;
  localparam int unsigned T_REFI_W = 16;
  localparam int unsigned T_WAIT_W = 20;

  typedef struct packed {
    logic [T_SHORT_W-1:0] cl;
    logic [T_SHORT_W-1:0] cwl;
    logic [T_SHORT_W-1:0] t_rcd;
    logic [T_SHORT_W-1:0] t_rp;
    logic [T_SHORT_W-1:0] t_ras;
    logic [T_SHORT_W-1:0] t_rc;
    logic [T_SHORT_W-1:0] t_rrd_s;
    logic [T_SHORT_W-1:0] t_rrd_l;
    logic [T_SHORT_W-1:0] t_faw;
    logic [T_SHORT_W-1:0] t_ccd_s;
    logic [T_SHORT_W-1:0] t_ccd_l;
    logic [T_SHORT_W-1:0] t_wtr_s;
    logic [T_SHORT_W-1:0] t_wtr_l;
    logic [T_SHORT_W-1:0] t_wr;
    logic [T_SHORT_W-1:0] t_rtp;
    logic [T_SHORT_W-1:0] t_rtw;
    logic [T_SHORT_W-1:0] t_mrd;
    logic [T_SHORT_W-1:0] t_mod;
    logic [T_LONG_W-1:0]  t_rfc;
    logic [T_REFI_W-1:0]  t_refi;
    logic [T_LONG_W-1:0]  t_xpr;
    logic [T_LONG_W-1:0]  t_zqinit;
    logic [T_LONG_W-1:0]  t_dllk;
    logic [T_WAIT_W-1:0]  t_reset_cyc;
    logic [T_WAIT_W-1:0]  t_cke_cyc;
  } bfy_timing_t;

  typedef struct packed {
    logic [5:0] tphy_wrlat;
    logic [3:0] tphy_wrdata;
    logic [5:0] trddata_en;
    logic [5:0] tphy_rdlat;
  } bfy_dfi_timing_t;

  // smallest values the design supports
  localparam int unsigned T_RRD_S_MIN = 4;
  localparam int unsigned T_CCD_S_MIN = 4;
  localparam int unsigned TPHY_WRLAT_MIN = 8;
  localparam int unsigned TRDDATA_EN_MIN = 8;

  // DDR4-2933 8 Gb x8 reset values
  localparam bfy_timing_t TIMING_RESET = '{
      cl: 8'd21,
      cwl: 8'd16,
      t_rcd: 8'd21,
      t_rp: 8'd21,
      t_ras: 8'd47,
      t_rc: 8'd68,
      t_rrd_s: 8'd4,
      t_rrd_l: 8'd8,
      t_faw: 8'd31,
      t_ccd_s: 8'd4,
      t_ccd_l: 8'd8,
      t_wtr_s: 8'd4,
      t_wtr_l: 8'd11,
      t_wr: 8'd22,
      t_rtp: 8'd11,
      t_rtw: 8'd11,
      t_mrd: 8'd8,
      t_mod: 8'd24,
      t_rfc: 11'd514,
      t_refi: 16'd11440,
      t_xpr: 11'd528,
      t_zqinit: 11'd1024,
      t_dllk: 11'd1024,
      t_reset_cyc: 20'd73340,
      t_cke_cyc: 20'd183350
  };

  localparam bfy_dfi_timing_t DFI_TIMING_RESET = '{
      tphy_wrlat: 6'd14,
      tphy_wrdata: 4'd2,
      trddata_en: 6'd19,
      tphy_rdlat: 6'd8
  };

  // mode registers MR6 down to MR0: tCCD_L 8, DM on, CWL 16, DLL on, CL 21, WR 22, DLL reset
  localparam logic [NUM_MR-1:0][MR_W-1:0] MR_RESET = '{
      14'h1000,
      14'h0400,
      14'h0000,
      14'h0000,
      14'h0028,
      14'h0001,
      14'h0F74
  };

  localparam int unsigned MR0_DLL_RESET_BIT = 8;

  // access from a port to its command generator
  typedef struct packed {
    logic                   write;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_BURST_W-1:0] col;
    logic [BUF_IDX_W-1:0]   buf_idx;
  } bfy_access_t;

  // one requestor's global FIFO slot, written by its command generator
  typedef struct packed {
    logic                   enter;
    bfy_cmd_e               cmd;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_BURST_W-1:0] col;
    logic [BUF_IDX_W-1:0]   buf_idx;
    logic [PHASE_W-1:0]     enter_phase;
  } bfy_slot_t;

  // command placed in one DFI phase
  typedef struct packed {
    logic                   valid;
    bfy_cmd_e               cmd;
    logic [REQ_W-1:0]       req;
    logic [BANK_W-1:0]      bank;
    logic [ROW_W-1:0]       row;
    logic [COL_BURST_W-1:0] col;
    logic [BUF_IDX_W-1:0]   buf_idx;
    logic [MR_W-1:0]        mr_value;
  } bfy_issue_t;

  // maintenance command from the refresh engine
  typedef struct packed {
    logic               valid;
    bfy_cmd_e           cmd;
    logic [PHASE_W-1:0] phase;
    logic [BANK_W-1:0]  bank;
    logic [MR_W-1:0]    mr_value;
  } bfy_maint_t;

  // access start reported to the latency monitor
  typedef struct packed {
    logic       valid;
    bfy_class_e acc_class;
  } bfy_start_t;

  // read line returned to a port
  typedef struct packed {
    logic                 valid;
    logic [REQ_W-1:0]     req;
    logic [BUF_IDX_W-1:0] buf_idx;
    logic                 err;
    logic [LINE_W-1:0]    data;
  } bfy_rline_t;

  // write line read from a port's buffer, mask high for unwritten bytes
  typedef struct packed {
    logic [LINE_W-1:0]      data;
    logic [LINE_MASK_W-1:0] mask;
  } bfy_wline_t;

  // register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ERR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_IRQ_EN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_VIOL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_VIOL_IRQ_EN = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_REF_MAX = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_REF_LIMIT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TIMING_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_DFI_BASE = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_MR_BASE = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_PART_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_BOUND_BASE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_MAXLAT_BASE = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_VIOL_CNT_BASE = 12'h380;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4246_5901;

  // timing register index, address = REG_TIMING_BASE + 4 * index
  localparam int unsigned TREG_CL = 0;
  localparam int unsigned TREG_CWL = 1;
  localparam int unsigned TREG_RCD = 2;
  localparam int unsigned TREG_RP = 3;
  localparam int unsigned TREG_RAS = 4;
  localparam int unsigned TREG_RC = 5;
  localparam int unsigned TREG_RRD_S = 6;
  localparam int unsigned TREG_RRD_L = 7;
  localparam int unsigned TREG_FAW = 8;
  localparam int unsigned TREG_CCD_S = 9;
  localparam int unsigned TREG_CCD_L = 10;
  localparam int unsigned TREG_WTR_S = 11;
  localparam int unsigned TREG_WTR_L = 12;
  localparam int unsigned TREG_WR = 13;
  localparam int unsigned TREG_RTP = 14;
  localparam int unsigned TREG_RTW = 15;
  localparam int unsigned TREG_MRD = 16;
  localparam int unsigned TREG_MOD = 17;
  localparam int unsigned TREG_RFC = 18;
  localparam int unsigned TREG_REFI = 19;
  localparam int unsigned TREG_XPR = 20;
  localparam int unsigned TREG_ZQINIT = 21;
  localparam int unsigned TREG_DLLK = 22;
  localparam int unsigned TREG_RESET_CYC = 23;
  localparam int unsigned TREG_CKE_CYC = 24;
  localparam int unsigned NUM_TREG = 25;

  // control, status and error bits
  localparam int unsigned CTRL_INIT_START = 0;
  localparam int unsigned CTRL_DRAIN_REQ = 1;
  localparam int unsigned CTRL_MON_EN = 2;
  localparam int unsigned CTRL_MON_CLEAR = 3;
  localparam int unsigned CTRL_TRAIN_EN = 4;

  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_INIT_BUSY = 1;
  localparam int unsigned STATUS_DRAINED = 2;
  localparam int unsigned STATUS_REF_PENDING = 3;
  localparam int unsigned STATUS_RESEQ_BUSY = 4;

  localparam int unsigned ERR_RD_MISSING = 0;
  localparam int unsigned ERR_RD_STRAY = 1;
  localparam int unsigned ERR_PART = 2;
  localparam int unsigned ERR_REF_LATE = 3;
  localparam int unsigned NUM_ERR = 4;

endpackage
