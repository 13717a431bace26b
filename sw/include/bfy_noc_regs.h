/* Butterfly NoC register map */

#ifndef BFY_NOC_REGS_H
#define BFY_NOC_REGS_H

/*
 * Every register is a 32-bit word. Write whole words only (all byte strobes
 * set). Unused bits read zero and must be written zero. Access types:
 * RW read-write, RO read-only, W1C write one to clear, W1P write one to act
 * (reads zero). Schedule registers (TABLE, PERIOD, CHAN_POS) are written
 * only while CTRL.RUN reads 0 and STATUS.IDLE is set.
 */

/* mesh */
#define BFY_NOC_NODE_COUNT 12u
#define BFY_NOC_REQ_COUNT 8u
#define BFY_NOC_CH_COUNT 4u
#define BFY_NOC_CONN_COUNT 32u
#define BFY_NOC_FLOW_COUNT 64u
#define BFY_NOC_CONN(q, ch) (4u * (unsigned)(q) + (unsigned)(ch))
#define BFY_NOC_FLOW_REQUEST(c) ((unsigned)(c))
#define BFY_NOC_FLOW_RESPONSE(c) (BFY_NOC_CONN_COUNT + (unsigned)(c))

/* router ports */
#define BFY_NOC_PORT_LOCAL 0u
#define BFY_NOC_PORT_EAST 1u
#define BFY_NOC_PORT_WEST 2u
#define BFY_NOC_PORT_SOUTH 3u
#define BFY_NOC_PORT_NORTH 4u

/* ID, RO */
#define BFY_NOC_ID_OFFSET 0x000u
#define BFY_NOC_ID_RESET 0x4E4F4301u

/* CTRL, RW */
#define BFY_NOC_CTRL_OFFSET 0x004u
#define BFY_NOC_CTRL_RESET 0x00000003u
#define BFY_NOC_CTRL_RUN_SHIFT 0u
#define BFY_NOC_CTRL_RUN_MASK 0x00000001u
#define BFY_NOC_CTRL_MON_EN_SHIFT 1u
#define BFY_NOC_CTRL_MON_EN_MASK 0x00000002u
#define BFY_NOC_CTRL_MON_CLEAR_SHIFT 2u /* W1P */
#define BFY_NOC_CTRL_MON_CLEAR_MASK 0x00000004u
#define BFY_NOC_CTRL_IE_CHECK_SHIFT 8u
#define BFY_NOC_CTRL_IE_CHECK_MASK 0x00000100u
#define BFY_NOC_CTRL_IE_COLL_SHIFT 9u
#define BFY_NOC_CTRL_IE_COLL_MASK 0x00000200u
#define BFY_NOC_CTRL_IE_VIOL_SHIFT 10u
#define BFY_NOC_CTRL_IE_VIOL_MASK 0x00000400u

/* STATUS, RO */
#define BFY_NOC_STATUS_OFFSET 0x008u
#define BFY_NOC_STATUS_RESET 0x00000003u
#define BFY_NOC_STATUS_RUNNING_SHIFT 0u
#define BFY_NOC_STATUS_RUNNING_MASK 0x00000001u
#define BFY_NOC_STATUS_IDLE_SHIFT 1u
#define BFY_NOC_STATUS_IDLE_MASK 0x00000002u
#define BFY_NOC_STATUS_CHECK_BUSY_SHIFT 2u
#define BFY_NOC_STATUS_CHECK_BUSY_MASK 0x00000004u

/* ERR, W1C, sticky */
#define BFY_NOC_ERR_OFFSET 0x00Cu
#define BFY_NOC_ERR_RESET 0x00000000u
#define BFY_NOC_ERR_CHECK_SHIFT 0u
#define BFY_NOC_ERR_CHECK_MASK 0x00000001u
#define BFY_NOC_ERR_COLL_SHIFT 1u
#define BFY_NOC_ERR_COLL_MASK 0x00000002u

/* CHECK_INFO, RO, first refused case of the last start */
#define BFY_NOC_CHECK_INFO_OFFSET 0x010u
#define BFY_NOC_CHECK_INFO_RESET 0x00000000u
#define BFY_NOC_CHECK_INFO_KIND_SHIFT 0u
#define BFY_NOC_CHECK_INFO_KIND_MASK 0x00000003u
#define BFY_NOC_CHECK_INFO_SLOT_SHIFT 8u
#define BFY_NOC_CHECK_INFO_SLOT_MASK 0x00001F00u
#define BFY_NOC_CHECK_INFO_NODE_SHIFT 16u
#define BFY_NOC_CHECK_INFO_NODE_MASK 0x000F0000u
#define BFY_NOC_CHECK_INFO_PORT_SHIFT 20u
#define BFY_NOC_CHECK_INFO_PORT_MASK 0x00700000u
#define BFY_NOC_CHECK_INFO_CONN_SHIFT 24u
#define BFY_NOC_CHECK_INFO_CONN_MASK 0x1F000000u

/* CHECK_INFO.KIND values */
#define BFY_NOC_CHECK_NONE 0u
#define BFY_NOC_CHECK_COLLISION 1u
#define BFY_NOC_CHECK_NO_REQUEST 2u
#define BFY_NOC_CHECK_NO_RESPONSE 3u

/* COLL_INFO, RO, first collision since ERR.COLL was last clear */
#define BFY_NOC_COLL_INFO_OFFSET 0x014u
#define BFY_NOC_COLL_INFO_RESET 0x00000000u
#define BFY_NOC_COLL_INFO_NODE_SHIFT 0u
#define BFY_NOC_COLL_INFO_NODE_MASK 0x0000000Fu
#define BFY_NOC_COLL_INFO_PORT_SHIFT 4u
#define BFY_NOC_COLL_INFO_PORT_MASK 0x00000070u

/* PERIOD, RW, schedule */
#define BFY_NOC_PERIOD_OFFSET 0x018u
#define BFY_NOC_PERIOD_RESET 32u
#define BFY_NOC_PERIOD_SHIFT 0u
#define BFY_NOC_PERIOD_MASK 0x0000003Fu
#define BFY_NOC_PERIOD_MIN 1u
#define BFY_NOC_PERIOD_MAX 32u

/* CHAN_POS, RW, schedule, lower of the two channel address bits */
#define BFY_NOC_CHAN_POS_OFFSET 0x01Cu
#define BFY_NOC_CHAN_POS_RESET 12u
#define BFY_NOC_CHAN_POS_SHIFT 0u
#define BFY_NOC_CHAN_POS_MASK 0x0000003Fu
#define BFY_NOC_CHAN_POS_MIN 12u
#define BFY_NOC_CHAN_POS_MAX 33u

/* VIOL_BITS0 and VIOL_BITS1, W1C, sticky violation per flow */
#define BFY_NOC_VIOL_BITS_BASE 0x020u
#define BFY_NOC_VIOL_BITS_OFFSET(i) (BFY_NOC_VIOL_BITS_BASE + 4u * (unsigned)(i))
#define BFY_NOC_VIOL_BITS_COUNT 2u
#define BFY_NOC_VIOL_BITS_RESET 0x00000000u
#define BFY_NOC_VIOL_BITS0_OFFSET 0x020u
#define BFY_NOC_VIOL_BITS1_OFFSET 0x024u
#define BFY_NOC_VIOL_BITS_WORD(f) ((unsigned)(f) / 32u)
#define BFY_NOC_VIOL_BITS_BIT(f) (1u << ((unsigned)(f) % 32u))

/* TABLE[n][w], RW, schedule, entries 8w to 8w + 7 of node n */
#define BFY_NOC_TABLE_BASE 0x100u
#define BFY_NOC_TABLE_OFFSET(n, w)                                             \
  (BFY_NOC_TABLE_BASE + 16u * (unsigned)(n) + 4u * (unsigned)(w))
#define BFY_NOC_TABLE_WORDS 4u
#define BFY_NOC_TABLE_SLOTS 32u
#define BFY_NOC_TABLE_ENTRIES_PER_WORD 8u
#define BFY_NOC_TABLE_ENTRY_W 4u
#define BFY_NOC_TABLE_ENTRY_SHIFT(j) (4u * ((unsigned)(j) % 8u))
#define BFY_NOC_TABLE_ENTRY_MASK(j) (0xFu << BFY_NOC_TABLE_ENTRY_SHIFT(j))
#define BFY_NOC_TABLE_VALID 0x8u
#define BFY_NOC_TABLE_PEER_MASK 0x7u
#define BFY_NOC_TABLE_ENTRY(peer) (BFY_NOC_TABLE_VALID | ((unsigned)(peer) & 0x7u))

/*
 * Reset schedule, TABLE[n][w] by node and word. Keep it equal to
 * NOC_TABLE_RESET of rtl/noc/bfy_noc_pkg.sv, which scripts/noc_schedule.py
 * writes.
 */
#define BFY_NOC_TABLE_RESET_INIT                                               \
  {                                                                            \
    {0x00A00B00u, 0x00B00809u, 0x0080900Au, 0x80900A0Bu},                      \
    {0x00809A0Bu, 0x09A0B000u, 0x0B000008u, 0x0000809Au},                      \
    {0x0090B008u, 0x90B080A0u, 0x0080A000u, 0x0A00090Bu},                      \
    {0x009008B0u, 0x908B0A00u, 0xB0A00000u, 0xA0000908u},                      \
    {0xE0D809CFu, 0x0809CFBAu, 0x9CFBAE0Du, 0x0BAED080u},                      \
    {0xE0A9BFC0u, 0x9BF0C80Du, 0xFC800DEAu, 0x80DE0A9Bu},                      \
    {0xF0BE80C0u, 0xE80C09ADu, 0xC009ADFBu, 0x9ADFBE80u},                      \
    {0xFC08A0DBu, 0x8A0D0BE9u, 0xD0BE09FCu, 0xE09FC08Au},                      \
    {0x000B9000u, 0xB9000A80u, 0x00A80000u, 0xA8000B90u},                      \
    {0x000B0009u, 0xB00098A0u, 0x098A0000u, 0x8A000B00u},                      \
    {0x08A00009u, 0x00009B00u, 0x090B008Au, 0xB0008A00u},                      \
    {0x000000A8u, 0x000A8B09u, 0xA80B9000u, 0xB0900000u},                      \
  }

/* BOUND[f], RW, bound of flow f in cycles */
#define BFY_NOC_BOUND_BASE 0x200u
#define BFY_NOC_BOUND_OFFSET(f) (BFY_NOC_BOUND_BASE + 4u * (unsigned)(f))
#define BFY_NOC_BOUND_SHIFT 0u
#define BFY_NOC_BOUND_MASK 0x00000FFFu

/* reset bounds by flow, request flows 0 to 31 first */
#define BFY_NOC_BOUND_RESET_INIT                                               \
  {                                                                            \
    35u, 36u, 37u, 38u, 36u, 35u, 36u, 37u,                                    \
    37u, 36u, 35u, 36u, 38u, 37u, 36u, 35u,                                    \
    35u, 36u, 37u, 38u, 36u, 35u, 36u, 37u,                                    \
    37u, 36u, 35u, 36u, 38u, 37u, 36u, 35u,                                    \
    25u, 26u, 27u, 28u, 26u, 25u, 26u, 27u,                                    \
    27u, 26u, 25u, 26u, 28u, 27u, 26u, 25u,                                    \
    25u, 26u, 27u, 28u, 26u, 25u, 26u, 27u,                                    \
    27u, 26u, 25u, 26u, 28u, 27u, 26u, 25u,                                    \
  }

/* MAXLAT[f], RO, largest latency of a sent flit in cycles */
#define BFY_NOC_MAXLAT_BASE 0x300u
#define BFY_NOC_MAXLAT_OFFSET(f) (BFY_NOC_MAXLAT_BASE + 4u * (unsigned)(f))
#define BFY_NOC_MAXLAT_RESET 0x00000000u
#define BFY_NOC_MAXLAT_SHIFT 0u
#define BFY_NOC_MAXLAT_MASK 0x00000FFFu

/* VIOL_CNT[f], RO, violations of flow f, saturating */
#define BFY_NOC_VIOL_CNT_BASE 0x400u
#define BFY_NOC_VIOL_CNT_OFFSET(f) (BFY_NOC_VIOL_CNT_BASE + 4u * (unsigned)(f))
#define BFY_NOC_VIOL_CNT_RESET 0x00000000u
#define BFY_NOC_VIOL_CNT_SHIFT 0u
#define BFY_NOC_VIOL_CNT_MASK 0x0000FFFFu

#endif /* BFY_NOC_REGS_H */
