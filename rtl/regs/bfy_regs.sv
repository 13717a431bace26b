// Register file

module bfy_regs
  import bfy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests from the APB bridge
    input  logic                  bridge_regs_req_valid,
    input  logic                  bridge_regs_req_write,
    // Byte address bits 1:0 are ignored, every register is a whole word.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] bridge_regs_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] bridge_regs_req_wdata,
    input  logic [           3:0] bridge_regs_req_strb,
    output logic [APB_DATA_W-1:0] regs_bridge_resp_rdata,
    output logic                  regs_bridge_resp_err,

    // configuration
    output bfy_timing_t                                                 cfg_timing,
    output bfy_dfi_timing_t                                             cfg_dfi_timing,
    output logic            [     NUM_MR-1:0][     MR_W-1:0]            cfg_mr,
    output logic            [    NUM_REQ-1:0][ NUM_BANK-1:0]            cfg_part,
    output logic                                                        cfg_train_en,
    output logic                                                        cfg_mon_en,
    output logic            [    NUM_REQ-1:0][NUM_CLASS-1:0][LAT_W-1:0] cfg_bound,
    output logic            [REF_DELAY_W-1:0]                           cfg_ref_limit,

    // control
    output logic regs_mon_clear,
    output logic regs_sched_init_start,
    output logic regs_sched_reseq_start,
    output logic regs_sched_reseq_mrs,
    output logic regs_port_open,
    output logic regs_port_drain,

    // status
    input logic               sched_regs_init_done,
    input logic               sched_regs_init_busy,
    input logic               sched_regs_reseq_busy,
    input logic               sched_regs_ref_pending,
    input logic               sched_regs_idle,
    input logic [NUM_REQ-1:0] port_regs_idle,
    input logic               wdp_regs_idle,
    input logic               rdp_regs_idle,
    input logic               rdp_regs_rd_missing,
    input logic               rdp_regs_rd_stray,

    // latency monitor
    input logic [    NUM_REQ-1:0][ NUM_CLASS-1:0][LAT_W-1:0] mon_regs_maxlat,
    input logic [    NUM_REQ-1:0][VIOL_CNT_W-1:0]            mon_regs_viol_cnt,
    input logic [    NUM_REQ-1:0]                            mon_regs_viol_set,
    input logic [REF_DELAY_W-1:0]                            mon_regs_ref_max,
    input logic                                              mon_regs_ref_late,

    output logic irq
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_DFI_REG = 4;
  localparam int unsigned NUM_BOUND = NUM_REQ * NUM_CLASS;
  localparam int unsigned CTRL_W = 5;
  localparam int unsigned DFI_FIELD_W = $bits(cfg_dfi_timing.tphy_wrlat);

  // word addresses
  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CTRL = REG_CTRL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_ERR = REG_ERR[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_ERR_IRQ_EN = REG_ERR_IRQ_EN[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_VIOL = REG_VIOL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_VIOL_IRQ_EN = REG_VIOL_IRQ_EN[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_REF_MAX = REG_REF_MAX[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_REF_LIMIT = REG_REF_LIMIT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_TIMING = REG_TIMING_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_DFI = REG_DFI_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_MR = REG_MR_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_PART = REG_PART_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_BOUND = REG_BOUND_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_MAXLAT = REG_MAXLAT_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_VIOL_CNT = REG_VIOL_CNT_BASE[APB_ADDR_W-1:2];

  // writable bits
  localparam logic [APB_DATA_W-1:0] ALL_ONES = '1;
  localparam logic [APB_DATA_W-1:0] CTRL_MASK = ~(ALL_ONES << CTRL_W);
  localparam logic [APB_DATA_W-1:0] ERR_MASK = ~(ALL_ONES << NUM_ERR);
  localparam logic [APB_DATA_W-1:0] VIOL_MASK = ~(ALL_ONES << NUM_REQ);
  localparam logic [APB_DATA_W-1:0] REF_LIMIT_MASK = ~(ALL_ONES << REF_DELAY_W);
  localparam logic [APB_DATA_W-1:0] MR_MASK = ~(ALL_ONES << MR_W);
  localparam logic [APB_DATA_W-1:0] PART_MASK = ~(ALL_ONES << NUM_BANK);
  localparam logic [APB_DATA_W-1:0] BOUND_MASK = ~(ALL_ONES << LAT_W);

  // reset values
  localparam logic [NUM_ERR-1:0] ERR_IRQ_EN_RESET = '1;
  localparam logic [NUM_REQ-1:0] VIOL_IRQ_EN_RESET = '1;
  localparam logic [REF_DELAY_W-1:0] REF_LIMIT_RESET = '1;
  localparam logic [NUM_REQ-1:0][NUM_CLASS-1:0][LAT_W-1:0] BOUND_RESET = '1;

  typedef enum logic [4:0] {
    REGION_NONE,
    REGION_ID,
    REGION_CTRL,
    REGION_STATUS,
    REGION_ERR,
    REGION_ERR_IRQ_EN,
    REGION_VIOL,
    REGION_VIOL_IRQ_EN,
    REGION_IRQ_STATUS,
    REGION_REF_MAX,
    REGION_REF_LIMIT,
    REGION_TIMING,
    REGION_DFI,
    REGION_MR,
    REGION_PART,
    REGION_BOUND,
    REGION_MAXLAT,
    REGION_VIOL_CNT
  } region_e;

  // Requestor r owns the two banks of bank group r mod 4 with bank
  // addresses 2 (r div 4) and 2 (r div 4) + 1.
  function automatic logic [NUM_REQ-1:0][NUM_BANK-1:0] part_reset();
    logic [NUM_REQ-1:0][NUM_BANK-1:0] mask;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      mask[r] = NUM_BANK'(2'b11) << ((r % NUM_BG) * BANKS_PER_BG + 2 * (r / NUM_BG));
    end
    return mask;
  endfunction

  localparam logic [NUM_REQ-1:0][NUM_BANK-1:0] PART_RESET = part_reset();

  function automatic logic [APB_DATA_W-1:0] timing_mask(int unsigned index);
    logic [APB_DATA_W-1:0] result;
    case (index)
      TREG_RFC, TREG_XPR, TREG_ZQINIT, TREG_DLLK: result = ~(ALL_ONES << T_LONG_W);
      TREG_REFI: result = ~(ALL_ONES << T_REFI_W);
      TREG_RESET_CYC, TREG_CKE_CYC: result = ~(ALL_ONES << T_WAIT_W);
      default: result = ~(ALL_ONES << T_SHORT_W);
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] timing_min(int unsigned index);
    logic [APB_DATA_W-1:0] result;
    case (index)
      TREG_RRD_S: result = T_RRD_S_MIN;
      TREG_CCD_S: result = T_CCD_S_MIN;
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] timing_value(bfy_timing_t timing, int unsigned index);
    logic [APB_DATA_W-1:0] result;
    case (index)
      TREG_CL: result = APB_DATA_W'(timing.cl);
      TREG_CWL: result = APB_DATA_W'(timing.cwl);
      TREG_RCD: result = APB_DATA_W'(timing.t_rcd);
      TREG_RP: result = APB_DATA_W'(timing.t_rp);
      TREG_RAS: result = APB_DATA_W'(timing.t_ras);
      TREG_RC: result = APB_DATA_W'(timing.t_rc);
      TREG_RRD_S: result = APB_DATA_W'(timing.t_rrd_s);
      TREG_RRD_L: result = APB_DATA_W'(timing.t_rrd_l);
      TREG_FAW: result = APB_DATA_W'(timing.t_faw);
      TREG_CCD_S: result = APB_DATA_W'(timing.t_ccd_s);
      TREG_CCD_L: result = APB_DATA_W'(timing.t_ccd_l);
      TREG_WTR_S: result = APB_DATA_W'(timing.t_wtr_s);
      TREG_WTR_L: result = APB_DATA_W'(timing.t_wtr_l);
      TREG_WR: result = APB_DATA_W'(timing.t_wr);
      TREG_RTP: result = APB_DATA_W'(timing.t_rtp);
      TREG_RTW: result = APB_DATA_W'(timing.t_rtw);
      TREG_MRD: result = APB_DATA_W'(timing.t_mrd);
      TREG_MOD: result = APB_DATA_W'(timing.t_mod);
      TREG_RFC: result = APB_DATA_W'(timing.t_rfc);
      TREG_REFI: result = APB_DATA_W'(timing.t_refi);
      TREG_XPR: result = APB_DATA_W'(timing.t_xpr);
      TREG_ZQINIT: result = APB_DATA_W'(timing.t_zqinit);
      TREG_DLLK: result = APB_DATA_W'(timing.t_dllk);
      TREG_RESET_CYC: result = APB_DATA_W'(timing.t_reset_cyc);
      TREG_CKE_CYC: result = APB_DATA_W'(timing.t_cke_cyc);
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic bfy_timing_t timing_update(bfy_timing_t timing, int unsigned index,
                                                logic [T_WAIT_W-1:0] value);
    bfy_timing_t next = timing;
    case (index)
      TREG_CL: next.cl = value[T_SHORT_W-1:0];
      TREG_CWL: next.cwl = value[T_SHORT_W-1:0];
      TREG_RCD: next.t_rcd = value[T_SHORT_W-1:0];
      TREG_RP: next.t_rp = value[T_SHORT_W-1:0];
      TREG_RAS: next.t_ras = value[T_SHORT_W-1:0];
      TREG_RC: next.t_rc = value[T_SHORT_W-1:0];
      TREG_RRD_S: next.t_rrd_s = value[T_SHORT_W-1:0];
      TREG_RRD_L: next.t_rrd_l = value[T_SHORT_W-1:0];
      TREG_FAW: next.t_faw = value[T_SHORT_W-1:0];
      TREG_CCD_S: next.t_ccd_s = value[T_SHORT_W-1:0];
      TREG_CCD_L: next.t_ccd_l = value[T_SHORT_W-1:0];
      TREG_WTR_S: next.t_wtr_s = value[T_SHORT_W-1:0];
      TREG_WTR_L: next.t_wtr_l = value[T_SHORT_W-1:0];
      TREG_WR: next.t_wr = value[T_SHORT_W-1:0];
      TREG_RTP: next.t_rtp = value[T_SHORT_W-1:0];
      TREG_RTW: next.t_rtw = value[T_SHORT_W-1:0];
      TREG_MRD: next.t_mrd = value[T_SHORT_W-1:0];
      TREG_MOD: next.t_mod = value[T_SHORT_W-1:0];
      TREG_RFC: next.t_rfc = value[T_LONG_W-1:0];
      TREG_REFI: next.t_refi = value[T_REFI_W-1:0];
      TREG_XPR: next.t_xpr = value[T_LONG_W-1:0];
      TREG_ZQINIT: next.t_zqinit = value[T_LONG_W-1:0];
      TREG_DLLK: next.t_dllk = value[T_LONG_W-1:0];
      TREG_RESET_CYC: next.t_reset_cyc = value[T_WAIT_W-1:0];
      TREG_CKE_CYC: next.t_cke_cyc = value[T_WAIT_W-1:0];
      default: next = timing;
    endcase
    return next;
  endfunction

  // DFI timing order: TPHY_WRLAT, TPHY_WRDATA, TRDDATA_EN, TPHY_RDLAT
  function automatic logic [APB_DATA_W-1:0] dfi_mask(int unsigned index);
    logic [APB_DATA_W-1:0] result;
    case (index)
      1: result = ~(ALL_ONES << $bits(cfg_dfi_timing.tphy_wrdata));
      default: result = ~(ALL_ONES << $bits(cfg_dfi_timing.tphy_wrlat));
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] dfi_min(int unsigned index);
    logic [APB_DATA_W-1:0] result;
    case (index)
      0: result = TPHY_WRLAT_MIN;
      2: result = TRDDATA_EN_MIN;
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] dfi_value(bfy_dfi_timing_t dfi, int unsigned index);
    logic [APB_DATA_W-1:0] result;
    case (index)
      0: result = APB_DATA_W'(dfi.tphy_wrlat);
      1: result = APB_DATA_W'(dfi.tphy_wrdata);
      2: result = APB_DATA_W'(dfi.trddata_en);
      default: result = APB_DATA_W'(dfi.tphy_rdlat);
    endcase
    return result;
  endfunction

  function automatic bfy_dfi_timing_t dfi_update(bfy_dfi_timing_t dfi, int unsigned index,
                                                 logic [DFI_FIELD_W-1:0] value);
    bfy_dfi_timing_t next = dfi;
    case (index)
      0: next.tphy_wrlat = value;
      1: next.tphy_wrdata = value[$bits(dfi.tphy_wrdata)-1:0];
      2: next.trddata_en = value;
      default: next.tphy_rdlat = value;
    endcase
    return next;
  endfunction

  // configuration and control state
  bfy_timing_t timing_q;
  bfy_dfi_timing_t dfi_timing_q;
  logic [NUM_MR-1:0][MR_W-1:0] mr_q;
  logic [NUM_REQ-1:0][NUM_BANK-1:0] part_q;
  logic [NUM_REQ-1:0][NUM_CLASS-1:0][LAT_W-1:0] bound_q;
  logic [REF_DELAY_W-1:0] ref_limit_q;
  logic drain_req_q;
  logic mon_en_q;
  logic train_en_q;
  logic [NUM_ERR-1:0] err_q;
  logic [NUM_ERR-1:0] err_irq_en_q;
  logic [NUM_REQ-1:0] viol_q;
  logic [NUM_REQ-1:0] viol_irq_en_q;
  logic irq_q;

  // pulses and reconfiguration tracking
  logic init_start_q;
  logic mon_clear_q;
  logic reseq_start_q;
  logic reseq_mrs_q;
  logic reseq_need_q;
  logic reseq_mrs_need_q;

  // response
  logic [APB_DATA_W-1:0] resp_rdata_q;
  logic resp_err_q;

  // decode
  logic [WORD_W-1:0] req_word;
  logic [WORD_W-1:0] timing_offset;
  logic [WORD_W-1:0] dfi_offset;
  logic [WORD_W-1:0] mr_offset;
  logic [WORD_W-1:0] part_offset;
  logic [WORD_W-1:0] bound_offset;
  logic [WORD_W-1:0] maxlat_offset;
  logic [WORD_W-1:0] viol_cnt_offset;
  region_e region;
  logic region_read_only;
  logic region_drain_only;
  int unsigned timing_index;
  int unsigned dfi_index;
  logic [$clog2(NUM_MR)-1:0] mr_index;
  logic [REQ_W-1:0] part_index;
  logic [REQ_W-1:0] bound_req;
  logic [$clog2(NUM_CLASS)-1:0] bound_class;
  logic [REQ_W-1:0] maxlat_req;
  logic [$clog2(NUM_CLASS)-1:0] maxlat_class;
  logic [REQ_W-1:0] viol_cnt_index;

  // checks
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_min;
  logic [NUM_BANK-1:0] part_new;
  logic [NUM_BANK-1:0] part_others;
  int unsigned part_count;
  logic part_count_ok;
  logic part_bad;
  logic idle_all;
  logic drained;
  logic pre_init;
  logic drain_legal;
  logic init_legal;
  logic write_err;
  logic read_err;
  logic write_ok;
  logic part_err_set;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] status_value;
  logic [APB_DATA_W-1:0] ctrl_value;
  logic ctrl_init_start;
  logic ctrl_drain_req;
  logic ctrl_mon_clear;
  logic reseq_start_d;
  logic [NUM_ERR-1:0] err_set;

  // decode the word address
  assign req_word = bridge_regs_req_addr[APB_ADDR_W-1:2];
  assign timing_offset = req_word - WORD_TIMING;
  assign dfi_offset = req_word - WORD_DFI;
  assign mr_offset = req_word - WORD_MR;
  assign part_offset = req_word - WORD_PART;
  assign bound_offset = req_word - WORD_BOUND;
  assign maxlat_offset = req_word - WORD_MAXLAT;
  assign viol_cnt_offset = req_word - WORD_VIOL_CNT;

  assign timing_index = 32'(timing_offset[$clog2(NUM_TREG)-1:0]);
  assign dfi_index = 32'(dfi_offset[$clog2(NUM_DFI_REG)-1:0]);
  assign mr_index = mr_offset[$clog2(NUM_MR)-1:0];
  assign part_index = part_offset[REQ_W-1:0];
  assign {bound_req, bound_class} = bound_offset[$clog2(NUM_BOUND)-1:0];
  assign {maxlat_req, maxlat_class} = maxlat_offset[$clog2(NUM_BOUND)-1:0];
  assign viol_cnt_index = viol_cnt_offset[REQ_W-1:0];

  // pick the register region
  always_comb begin
    region = REGION_NONE;
    if (req_word == WORD_ID) begin
      region = REGION_ID;
    end else if (req_word == WORD_CTRL) begin
      region = REGION_CTRL;
    end else if (req_word == WORD_STATUS) begin
      region = REGION_STATUS;
    end else if (req_word == WORD_ERR) begin
      region = REGION_ERR;
    end else if (req_word == WORD_ERR_IRQ_EN) begin
      region = REGION_ERR_IRQ_EN;
    end else if (req_word == WORD_VIOL) begin
      region = REGION_VIOL;
    end else if (req_word == WORD_VIOL_IRQ_EN) begin
      region = REGION_VIOL_IRQ_EN;
    end else if (req_word == WORD_IRQ_STATUS) begin
      region = REGION_IRQ_STATUS;
    end else if (req_word == WORD_REF_MAX) begin
      region = REGION_REF_MAX;
    end else if (req_word == WORD_REF_LIMIT) begin
      region = REGION_REF_LIMIT;
    end else if (timing_offset < WORD_W'(NUM_TREG)) begin
      region = REGION_TIMING;
    end else if (dfi_offset < WORD_W'(NUM_DFI_REG)) begin
      region = REGION_DFI;
    end else if (mr_offset < WORD_W'(NUM_MR)) begin
      region = REGION_MR;
    end else if (part_offset < WORD_W'(NUM_REQ)) begin
      region = REGION_PART;
    end else if (bound_offset < WORD_W'(NUM_BOUND)) begin
      region = REGION_BOUND;
    end else if (maxlat_offset < WORD_W'(NUM_BOUND)) begin
      region = REGION_MAXLAT;
    end else if (viol_cnt_offset < WORD_W'(NUM_REQ)) begin
      region = REGION_VIOL_CNT;
    end
  end

  assign region_read_only = (region == REGION_ID) || (region == REGION_STATUS) ||
      (region == REGION_IRQ_STATUS) || (region == REGION_REF_MAX) || (region == REGION_MAXLAT) ||
      (region == REGION_VIOL_CNT);
  assign region_drain_only = (region == REGION_TIMING) || (region == REGION_DFI) ||
      (region == REGION_MR) || (region == REGION_PART);

  // derive drain and initialization state
  // An initialization in progress is never drained, so neither a second
  // INIT_START nor a drain-only write can land in the middle of it.
  assign idle_all = sched_regs_idle && (&port_regs_idle) && wdp_regs_idle && rdp_regs_idle &&
      !sched_regs_ref_pending && !sched_regs_reseq_busy && !sched_regs_init_busy;
  assign drained = drain_req_q && idle_all;
  assign pre_init = !sched_regs_init_done && !sched_regs_init_busy && !init_start_q;
  assign drain_legal = drained || pre_init;
  assign init_legal = drained || pre_init;

  assign status_value = APB_DATA_W'({
    sched_regs_reseq_busy,
    sched_regs_ref_pending,
    drained,
    sched_regs_init_busy,
    sched_regs_init_done
  });
  assign ctrl_value = APB_DATA_W'({train_en_q, 1'b0, mon_en_q, drain_req_q, 1'b0});

  assign ctrl_init_start = bridge_regs_req_wdata[CTRL_INIT_START];
  assign ctrl_drain_req = bridge_regs_req_wdata[CTRL_DRAIN_REQ];
  assign ctrl_mon_clear = bridge_regs_req_wdata[CTRL_MON_CLEAR];

  // check the partition mask against the other requestors
  assign part_new = bridge_regs_req_wdata[NUM_BANK-1:0];
  assign part_count = $unsigned($countones(part_new));
  assign part_count_ok = (part_count == 0) || (part_count == 1) || (part_count == 2) ||
      (part_count == 4) || (part_count == 8) || (part_count == 16);

  always_comb begin
    part_others = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (REQ_W'(r) != part_index) begin
        part_others = part_others | part_q[r];
      end
    end
  end

  assign part_bad = !part_count_ok || ((part_new & part_others) != '0);

  // select the writable bits and minimum of the addressed register
  always_comb begin
    write_mask = '0;
    write_min  = '0;
    case (region)
      REGION_CTRL: write_mask = CTRL_MASK;
      REGION_ERR, REGION_ERR_IRQ_EN: write_mask = ERR_MASK;
      REGION_VIOL, REGION_VIOL_IRQ_EN: write_mask = VIOL_MASK;
      REGION_REF_LIMIT: write_mask = REF_LIMIT_MASK;
      REGION_TIMING: begin
        write_mask = timing_mask(timing_index);
        write_min  = timing_min(timing_index);
      end
      REGION_DFI: begin
        write_mask = dfi_mask(dfi_index);
        write_min  = dfi_min(dfi_index);
      end
      REGION_MR: write_mask = MR_MASK;
      REGION_PART: write_mask = PART_MASK;
      REGION_BOUND: write_mask = BOUND_MASK;
      REGION_NONE, REGION_ID, REGION_STATUS, REGION_IRQ_STATUS, REGION_REF_MAX, REGION_MAXLAT,
      REGION_VIOL_CNT:
      write_mask = '0;
      default: write_mask = '0;
    endcase
  end

  // decide the outcome of the request
  always_comb begin
    write_err = 1'b0;
    if ((region == REGION_NONE) || region_read_only) begin
      write_err = 1'b1;
    end else if (bridge_regs_req_strb != 4'hF) begin
      write_err = 1'b1;
    end else if ((bridge_regs_req_wdata & ~write_mask) != '0) begin
      write_err = 1'b1;
    end else if (bridge_regs_req_wdata < write_min) begin
      write_err = 1'b1;
    end else if (region_drain_only && !drain_legal) begin
      write_err = 1'b1;
    end else if ((region == REGION_CTRL) && ctrl_init_start && !init_legal) begin
      write_err = 1'b1;
    end else if ((region == REGION_PART) && part_bad) begin
      write_err = 1'b1;
    end
  end

  assign read_err = (region == REGION_NONE);
  assign write_ok = bridge_regs_req_valid && bridge_regs_req_write && !write_err;

  // A partition write that passes every other check but overlaps or has a
  // bad bank count flags ERR.PART.
  assign part_err_set = bridge_regs_req_valid && bridge_regs_req_write &&
      (region == REGION_PART) && part_bad && (bridge_regs_req_strb == 4'hF) &&
      ((bridge_regs_req_wdata & ~PART_MASK) == '0) && drain_legal;

  // select read data
  always_comb begin
    read_data = '0;
    case (region)
      REGION_ID: read_data = ID_VALUE;
      REGION_CTRL: read_data = ctrl_value;
      REGION_STATUS: read_data = status_value;
      REGION_ERR: read_data = APB_DATA_W'(err_q);
      REGION_ERR_IRQ_EN: read_data = APB_DATA_W'(err_irq_en_q);
      REGION_VIOL: read_data = APB_DATA_W'(viol_q);
      REGION_VIOL_IRQ_EN: read_data = APB_DATA_W'(viol_irq_en_q);
      REGION_IRQ_STATUS: read_data = APB_DATA_W'(irq_q);
      REGION_REF_MAX: read_data = APB_DATA_W'(mon_regs_ref_max);
      REGION_REF_LIMIT: read_data = APB_DATA_W'(ref_limit_q);
      REGION_TIMING: read_data = timing_value(timing_q, timing_index);
      REGION_DFI: read_data = dfi_value(dfi_timing_q, dfi_index);
      REGION_MR: read_data = APB_DATA_W'(mr_q[mr_index]);
      REGION_PART: read_data = APB_DATA_W'(part_q[part_index]);
      REGION_BOUND: read_data = APB_DATA_W'(bound_q[bound_req][bound_class]);
      REGION_MAXLAT: read_data = APB_DATA_W'(mon_regs_maxlat[maxlat_req][maxlat_class]);
      REGION_VIOL_CNT: read_data = APB_DATA_W'(mon_regs_viol_cnt[viol_cnt_index]);
      REGION_NONE: read_data = '0;
      default: read_data = '0;
    endcase
  end

  // answer every request in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_rdata_q <= '0;
      resp_err_q   <= 1'b0;
    end else if (bridge_regs_req_valid) begin
      resp_rdata_q <= bridge_regs_req_write ? '0 : read_data;
      resp_err_q   <= bridge_regs_req_write ? write_err : read_err;
    end
  end

  assign regs_bridge_resp_rdata = resp_rdata_q;
  assign regs_bridge_resp_err   = resp_err_q;

  // write the drain-only configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q     <= TIMING_RESET;
      dfi_timing_q <= DFI_TIMING_RESET;
      mr_q         <= MR_RESET;
      part_q       <= PART_RESET;
    end else if (write_ok) begin
      if (region == REGION_TIMING) begin
        timing_q <= timing_update(timing_q, timing_index, bridge_regs_req_wdata[T_WAIT_W-1:0]);
      end
      if (region == REGION_DFI) begin
        dfi_timing_q <= dfi_update(dfi_timing_q, dfi_index, bridge_regs_req_wdata[DFI_FIELD_W-1:0]);
      end
      if (region == REGION_MR) begin
        mr_q[mr_index] <= bridge_regs_req_wdata[MR_W-1:0];
      end
      if (region == REGION_PART) begin
        part_q[part_index] <= part_new;
      end
    end
  end

  // write the bounds and the reference limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q     <= BOUND_RESET;
      ref_limit_q <= REF_LIMIT_RESET;
    end else if (write_ok) begin
      if (region == REGION_BOUND) begin
        bound_q[bound_req][bound_class] <= bridge_regs_req_wdata[LAT_W-1:0];
      end
      if (region == REGION_REF_LIMIT) begin
        ref_limit_q <= bridge_regs_req_wdata[REF_DELAY_W-1:0];
      end
    end
  end

  // write the control fields and interrupt enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_req_q   <= 1'b0;
      mon_en_q      <= 1'b1;
      train_en_q    <= 1'b1;
      err_irq_en_q  <= ERR_IRQ_EN_RESET;
      viol_irq_en_q <= VIOL_IRQ_EN_RESET;
    end else if (write_ok) begin
      if (region == REGION_CTRL) begin
        drain_req_q <= ctrl_drain_req;
        mon_en_q    <= bridge_regs_req_wdata[CTRL_MON_EN];
        train_en_q  <= bridge_regs_req_wdata[CTRL_TRAIN_EN];
      end
      if (region == REGION_ERR_IRQ_EN) begin
        err_irq_en_q <= bridge_regs_req_wdata[NUM_ERR-1:0];
      end
      if (region == REGION_VIOL_IRQ_EN) begin
        viol_irq_en_q <= bridge_regs_req_wdata[NUM_REQ-1:0];
      end
    end
  end

  // A drain release starts the resequence only once the DRAM has been
  // initialized. An accepted INIT_START drops the pending resequence,
  // because initialization writes every mode register and idles every bank.
  assign reseq_start_d = write_ok && (region == REGION_CTRL) && drain_req_q && !ctrl_drain_req &&
      !ctrl_init_start && reseq_need_q && sched_regs_init_done;

  // issue the control pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q  <= 1'b0;
      mon_clear_q   <= 1'b0;
      reseq_start_q <= 1'b0;
      reseq_mrs_q   <= 1'b0;
    end else begin
      init_start_q  <= write_ok && (region == REGION_CTRL) && ctrl_init_start;
      mon_clear_q   <= write_ok && (region == REGION_CTRL) && ctrl_mon_clear;
      reseq_start_q <= reseq_start_d;
      reseq_mrs_q   <= reseq_start_d && reseq_mrs_need_q;
    end
  end

  // remember reconfiguration writes made under a drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseq_need_q     <= 1'b0;
      reseq_mrs_need_q <= 1'b0;
    end else if (write_ok) begin
      if ((region == REGION_CTRL) && (ctrl_init_start || reseq_start_d)) begin
        reseq_need_q     <= 1'b0;
        reseq_mrs_need_q <= 1'b0;
      end else if (drain_req_q && (region == REGION_PART)) begin
        reseq_need_q <= 1'b1;
      end else if (drain_req_q && ((region == REGION_MR) || ((region == REGION_TIMING) &&
                   ((timing_index == TREG_CL) || (timing_index == TREG_CWL))))) begin
        reseq_need_q     <= 1'b1;
        reseq_mrs_need_q <= 1'b1;
      end
    end
  end

  // collect sticky errors and violations, a set wins over a clear
  always_comb begin
    err_set = '0;
    err_set[ERR_RD_MISSING] = rdp_regs_rd_missing;
    err_set[ERR_RD_STRAY] = rdp_regs_rd_stray;
    err_set[ERR_PART] = part_err_set;
    err_set[ERR_REF_LATE] = mon_regs_ref_late;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else if ((err_set != '0) || (write_ok && (region == REGION_ERR))) begin
      err_q <= (write_ok && (region == REGION_ERR) ?
          err_q & ~bridge_regs_req_wdata[NUM_ERR-1:0] : err_q) | err_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      viol_q <= '0;
    end else if ((mon_regs_viol_set != '0) || (write_ok && (region == REGION_VIOL))) begin
      viol_q <= (write_ok && (region == REGION_VIOL) ?
          viol_q & ~bridge_regs_req_wdata[NUM_REQ-1:0] : viol_q) | mon_regs_viol_set;
    end
  end

  // raise the interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= ((err_q & err_irq_en_q) != '0) || ((viol_q & viol_irq_en_q) != '0);
    end
  end

  assign irq = irq_q;

  // drive configuration and control
  assign cfg_timing = timing_q;
  assign cfg_dfi_timing = dfi_timing_q;
  assign cfg_mr = mr_q;
  assign cfg_part = part_q;
  assign cfg_train_en = train_en_q;
  assign cfg_mon_en = mon_en_q;
  assign cfg_bound = bound_q;
  assign cfg_ref_limit = ref_limit_q;

  assign regs_mon_clear = mon_clear_q;
  assign regs_sched_init_start = init_start_q;
  assign regs_sched_reseq_start = reseq_start_q;
  assign regs_sched_reseq_mrs = reseq_mrs_q;
  assign regs_port_drain = drain_req_q;

  // Close the ports in the cycle of an init or resequence start pulse,
  // because the scheduler raises its busy status only in the next cycle.
  assign regs_port_open = sched_regs_init_done && !sched_regs_reseq_busy && !reseq_start_q &&
      !init_start_q;

endmodule
