/* Register header check */

#include <stdio.h>

#include "bfy_dmc_regs.h"

static unsigned passed;
static unsigned failed;

static void check(const char *name, unsigned long actual, unsigned long expected)
{
  if (actual == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: header 0x%lx, specification 0x%lx\n", name, actual, expected);
  }
}

#define CHECK(macro, expected) check(#macro, (unsigned long)(macro), (unsigned long)(expected))

/* timing registers as the interface specification lists them */
struct timing_row {
  const char *name;
  unsigned index;
  unsigned header_mask;
  unsigned header_reset;
  unsigned bits;
  unsigned reset;
};

static const struct timing_row timing_rows[] = {
    {"CL", BFY_DMC_TIMING_CL, BFY_DMC_TIMING_CL_MASK, BFY_DMC_TIMING_CL_RESET, 8, 21},
    {"CWL", BFY_DMC_TIMING_CWL, BFY_DMC_TIMING_CWL_MASK, BFY_DMC_TIMING_CWL_RESET, 8, 16},
    {"tRCD", BFY_DMC_TIMING_RCD, BFY_DMC_TIMING_RCD_MASK, BFY_DMC_TIMING_RCD_RESET, 8, 21},
    {"tRP", BFY_DMC_TIMING_RP, BFY_DMC_TIMING_RP_MASK, BFY_DMC_TIMING_RP_RESET, 8, 21},
    {"tRAS", BFY_DMC_TIMING_RAS, BFY_DMC_TIMING_RAS_MASK, BFY_DMC_TIMING_RAS_RESET, 8, 47},
    {"tRC", BFY_DMC_TIMING_RC, BFY_DMC_TIMING_RC_MASK, BFY_DMC_TIMING_RC_RESET, 8, 68},
    {"tRRD_S", BFY_DMC_TIMING_RRD_S, BFY_DMC_TIMING_RRD_S_MASK, BFY_DMC_TIMING_RRD_S_RESET, 8, 4},
    {"tRRD_L", BFY_DMC_TIMING_RRD_L, BFY_DMC_TIMING_RRD_L_MASK, BFY_DMC_TIMING_RRD_L_RESET, 8, 8},
    {"tFAW", BFY_DMC_TIMING_FAW, BFY_DMC_TIMING_FAW_MASK, BFY_DMC_TIMING_FAW_RESET, 8, 31},
    {"tCCD_S", BFY_DMC_TIMING_CCD_S, BFY_DMC_TIMING_CCD_S_MASK, BFY_DMC_TIMING_CCD_S_RESET, 8, 4},
    {"tCCD_L", BFY_DMC_TIMING_CCD_L, BFY_DMC_TIMING_CCD_L_MASK, BFY_DMC_TIMING_CCD_L_RESET, 8, 8},
    {"tWTR_S", BFY_DMC_TIMING_WTR_S, BFY_DMC_TIMING_WTR_S_MASK, BFY_DMC_TIMING_WTR_S_RESET, 8, 4},
    {"tWTR_L", BFY_DMC_TIMING_WTR_L, BFY_DMC_TIMING_WTR_L_MASK, BFY_DMC_TIMING_WTR_L_RESET, 8, 11},
    {"tWR", BFY_DMC_TIMING_WR, BFY_DMC_TIMING_WR_MASK, BFY_DMC_TIMING_WR_RESET, 8, 22},
    {"tRTP", BFY_DMC_TIMING_RTP, BFY_DMC_TIMING_RTP_MASK, BFY_DMC_TIMING_RTP_RESET, 8, 11},
    {"tRTW", BFY_DMC_TIMING_RTW, BFY_DMC_TIMING_RTW_MASK, BFY_DMC_TIMING_RTW_RESET, 8, 11},
    {"tMRD", BFY_DMC_TIMING_MRD, BFY_DMC_TIMING_MRD_MASK, BFY_DMC_TIMING_MRD_RESET, 8, 8},
    {"tMOD", BFY_DMC_TIMING_MOD, BFY_DMC_TIMING_MOD_MASK, BFY_DMC_TIMING_MOD_RESET, 8, 24},
    {"tRFC", BFY_DMC_TIMING_RFC, BFY_DMC_TIMING_RFC_MASK, BFY_DMC_TIMING_RFC_RESET, 11, 514},
    {"tREFI", BFY_DMC_TIMING_REFI, BFY_DMC_TIMING_REFI_MASK, BFY_DMC_TIMING_REFI_RESET, 16, 11440},
    {"tXPR", BFY_DMC_TIMING_XPR, BFY_DMC_TIMING_XPR_MASK, BFY_DMC_TIMING_XPR_RESET, 11, 528},
    {"tZQinit", BFY_DMC_TIMING_ZQINIT, BFY_DMC_TIMING_ZQINIT_MASK, BFY_DMC_TIMING_ZQINIT_RESET, 11,
     1024},
    {"tDLLK", BFY_DMC_TIMING_DLLK, BFY_DMC_TIMING_DLLK_MASK, BFY_DMC_TIMING_DLLK_RESET, 11, 1024},
    {"T_RESET_CYC", BFY_DMC_TIMING_RESET_CYC, BFY_DMC_TIMING_RESET_CYC_MASK,
     BFY_DMC_TIMING_RESET_CYC_RESET, 20, 73340},
    {"T_CKE_CYC", BFY_DMC_TIMING_CKE_CYC, BFY_DMC_TIMING_CKE_CYC_MASK,
     BFY_DMC_TIMING_CKE_CYC_RESET, 20, 183350},
};

static void check_fixed(void)
{
  printf("checking fixed registers\n");
  CHECK(BFY_DMC_ID_OFFSET, 0x000);
  CHECK(BFY_DMC_ID_RESET, 0x42465901);
  CHECK(BFY_DMC_CTRL_OFFSET, 0x004);
  CHECK(BFY_DMC_CTRL_RESET, 0x00000014);
  CHECK(BFY_DMC_CTRL_INIT_START_MASK, 1u << 0);
  CHECK(BFY_DMC_CTRL_DRAIN_REQ_MASK, 1u << 1);
  CHECK(BFY_DMC_CTRL_MON_EN_MASK, 1u << 2);
  CHECK(BFY_DMC_CTRL_MON_CLEAR_MASK, 1u << 3);
  CHECK(BFY_DMC_CTRL_TRAIN_EN_MASK, 1u << 4);
  CHECK(BFY_DMC_CTRL_TRAIN_EN_SHIFT, 4);
  CHECK(BFY_DMC_STATUS_OFFSET, 0x008);
  CHECK(BFY_DMC_STATUS_RESET, 0);
  CHECK(BFY_DMC_STATUS_INIT_DONE_MASK, 1u << 0);
  CHECK(BFY_DMC_STATUS_INIT_BUSY_MASK, 1u << 1);
  CHECK(BFY_DMC_STATUS_DRAINED_MASK, 1u << 2);
  CHECK(BFY_DMC_STATUS_REF_PENDING_MASK, 1u << 3);
  CHECK(BFY_DMC_STATUS_RESEQ_BUSY_MASK, 1u << 4);
  CHECK(BFY_DMC_ERR_OFFSET, 0x00C);
  CHECK(BFY_DMC_ERR_RESET, 0);
  CHECK(BFY_DMC_ERR_RD_MISSING_MASK, 1u << 0);
  CHECK(BFY_DMC_ERR_RD_STRAY_MASK, 1u << 1);
  CHECK(BFY_DMC_ERR_PART_MASK, 1u << 2);
  CHECK(BFY_DMC_ERR_REF_LATE_MASK, 1u << 3);
  CHECK(BFY_DMC_ERR_IRQ_EN_OFFSET, 0x010);
  CHECK(BFY_DMC_ERR_IRQ_EN_RESET, 0x0000000F);
  CHECK(BFY_DMC_VIOL_OFFSET, 0x014);
  CHECK(BFY_DMC_VIOL_RESET, 0);
  CHECK(BFY_DMC_VIOL_MASK, 0xFF);
  CHECK(BFY_DMC_VIOL_IRQ_EN_OFFSET, 0x018);
  CHECK(BFY_DMC_VIOL_IRQ_EN_RESET, 0x000000FF);
  CHECK(BFY_DMC_IRQ_STATUS_OFFSET, 0x01C);
  CHECK(BFY_DMC_IRQ_STATUS_RESET, 0);
  CHECK(BFY_DMC_REF_MAX_OFFSET, 0x020);
  CHECK(BFY_DMC_REF_MAX_RESET, 0);
  CHECK(BFY_DMC_REF_MAX_MASK, 0xFFFF);
  CHECK(BFY_DMC_REF_LIMIT_OFFSET, 0x024);
  CHECK(BFY_DMC_REF_LIMIT_RESET, 0x0000FFFF);
}

static void check_timing(void)
{
  unsigned count = sizeof(timing_rows) / sizeof(timing_rows[0]);
  unsigned i;

  printf("checking %u timing registers\n", count);
  CHECK(BFY_DMC_TIMING_COUNT, 25);
  CHECK(count, 25);
  for (i = 0; i < count; i++) {
    const struct timing_row *row = &timing_rows[i];
    check(row->name, row->index, i);
    check(row->name, BFY_DMC_TIMING_OFFSET(row->index), 0x040 + 4 * i);
    check(row->name, row->header_mask, (1ul << row->bits) - 1);
    check(row->name, row->header_reset, row->reset);
  }
  CHECK(BFY_DMC_TIMING_RRD_S_MIN, 4);
  CHECK(BFY_DMC_TIMING_CCD_S_MIN, 4);
}

static void check_dfi_and_mr(void)
{
  static const unsigned mr_reset[] = {0x0F74, 0x0001, 0x0028, 0x0000, 0x0000, 0x0400, 0x1000};
  const unsigned header_mr_reset[] = {BFY_DMC_MR0_RESET, BFY_DMC_MR1_RESET, BFY_DMC_MR2_RESET,
                                      BFY_DMC_MR3_RESET, BFY_DMC_MR4_RESET, BFY_DMC_MR5_RESET,
                                      BFY_DMC_MR6_RESET};
  unsigned m;

  printf("checking DFI timing and mode registers\n");
  CHECK(BFY_DMC_TPHY_WRLAT_OFFSET, 0x0C0);
  CHECK(BFY_DMC_TPHY_WRLAT_RESET, 14);
  CHECK(BFY_DMC_TPHY_WRLAT_MASK, 0x3F);
  CHECK(BFY_DMC_TPHY_WRLAT_MIN, 8);
  CHECK(BFY_DMC_TPHY_WRDATA_OFFSET, 0x0C4);
  CHECK(BFY_DMC_TPHY_WRDATA_RESET, 2);
  CHECK(BFY_DMC_TPHY_WRDATA_MASK, 0xF);
  CHECK(BFY_DMC_TRDDATA_EN_OFFSET, 0x0C8);
  CHECK(BFY_DMC_TRDDATA_EN_RESET, 19);
  CHECK(BFY_DMC_TRDDATA_EN_MASK, 0x3F);
  CHECK(BFY_DMC_TRDDATA_EN_MIN, 8);
  CHECK(BFY_DMC_TPHY_RDLAT_OFFSET, 0x0CC);
  CHECK(BFY_DMC_TPHY_RDLAT_RESET, 8);
  CHECK(BFY_DMC_TPHY_RDLAT_MASK, 0x3F);
  CHECK(BFY_DMC_MR_COUNT, 7);
  CHECK(BFY_DMC_MR_MASK, 0x3FFF);
  for (m = 0; m < 7; m++) {
    check("BFY_DMC_MR_OFFSET", BFY_DMC_MR_OFFSET(m), 0x0E0 + 4 * m);
    check("BFY_DMC_MRn_RESET", header_mr_reset[m], mr_reset[m]);
  }
}

static void check_per_requestor(void)
{
  /* requestor r owns the two banks of bank group r mod 4 at bank address
     2 (r div 4) and 2 (r div 4) + 1, bank b = 4 BG + BA */
  static const unsigned part_reset[] = {0x0003, 0x0030, 0x0300, 0x3000,
                                        0x000C, 0x00C0, 0x0C00, 0xC000};
  unsigned r;
  unsigned k;

  printf("checking partition, bound, maximum latency and violation count registers\n");
  CHECK(BFY_DMC_PART_COUNT, 8);
  CHECK(BFY_DMC_PART_MASK, 0xFFFF);
  CHECK(BFY_DMC_REQ_COUNT, 8);
  CHECK(BFY_DMC_CLASS_COUNT, 4);
  CHECK(BFY_DMC_CLASS_OPEN_READ, 0);
  CHECK(BFY_DMC_CLASS_CLOSED_READ, 1);
  CHECK(BFY_DMC_CLASS_OPEN_WRITE, 2);
  CHECK(BFY_DMC_CLASS_CLOSED_WRITE, 3);
  CHECK(BFY_DMC_BOUND_RESET, 0x0000FFFF);
  CHECK(BFY_DMC_MAXLAT_RESET, 0);
  CHECK(BFY_DMC_VIOL_CNT_RESET, 0);
  for (r = 0; r < 8; r++) {
    check("BFY_DMC_PART_OFFSET", BFY_DMC_PART_OFFSET(r), 0x100 + 4 * r);
    check("BFY_DMC_PART_RESET", BFY_DMC_PART_RESET(r), part_reset[r]);
    check("BFY_DMC_VIOL_CNT_OFFSET", BFY_DMC_VIOL_CNT_OFFSET(r), 0x380 + 4 * r);
    for (k = 0; k < 4; k++) {
      check("BFY_DMC_BOUND_OFFSET", BFY_DMC_BOUND_OFFSET(r, k), 0x200 + 16 * r + 4 * k);
      check("BFY_DMC_MAXLAT_OFFSET", BFY_DMC_MAXLAT_OFFSET(r, k), 0x300 + 16 * r + 4 * k);
    }
  }
}

int main(void)
{
  check_fixed();
  check_timing();
  check_dfi_and_mr();
  check_per_requestor();
  printf("%u passed, %u failed\n", passed, failed);
  return failed != 0;
}
