/* NoC register header check */

#include <stdio.h>

#include "bfy_noc_regs.h"
#include "noc_expected.h"

static unsigned passed;
static unsigned failed;

static void check(const char *name, unsigned long actual, unsigned long expected)
{
  if (actual == expected) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: header 0x%lx, expected 0x%lx\n", name, actual, expected);
  }
}

#define CHECK(macro, expected) check(#macro, (unsigned long)(macro), (unsigned long)(expected))

static unsigned long field(unsigned long width, unsigned long shift)
{
  return ((1ul << width) - 1ul) << shift;
}

static void check_field(const char *name, unsigned long mask, unsigned long shift,
                        unsigned long width, unsigned long expected_shift)
{
  char label[96];

  snprintf(label, sizeof label, "%s shift", name);
  check(label, shift, expected_shift);
  snprintf(label, sizeof label, "%s mask", name);
  check(label, mask, field(width, expected_shift));
}

#define FIELD(prefix, width, expected_shift)                                   \
  check_field(#prefix, (unsigned long)(prefix##_MASK), (unsigned long)(prefix##_SHIFT), \
              (unsigned long)(width), (unsigned long)(expected_shift))

static void check_mesh(void)
{
  printf("checking mesh and port numbers\n");
  CHECK(BFY_NOC_NODE_COUNT, EXP_NOC_NUM_NODE);
  CHECK(BFY_NOC_NODE_COUNT, EXP_NOC_NX * EXP_NOC_NY);
  CHECK(BFY_NOC_REQ_COUNT, EXP_NOC_NUM_REQ);
  CHECK(BFY_NOC_CH_COUNT, EXP_NOC_NUM_CH);
  CHECK(BFY_NOC_CONN_COUNT, EXP_NOC_NUM_CONN);
  CHECK(BFY_NOC_FLOW_COUNT, EXP_NOC_NUM_FLOW);
  CHECK(BFY_NOC_CONN(5, 3), 5 * EXP_NOC_NUM_CH + 3);
  CHECK(BFY_NOC_FLOW_REQUEST(7), 7);
  CHECK(BFY_NOC_FLOW_RESPONSE(7), EXP_NOC_NUM_CONN + 7);
  CHECK(BFY_NOC_PORT_LOCAL, EXP_PORT_LOCAL);
  CHECK(BFY_NOC_PORT_EAST, EXP_PORT_EAST);
  CHECK(BFY_NOC_PORT_WEST, EXP_PORT_WEST);
  CHECK(BFY_NOC_PORT_SOUTH, EXP_PORT_SOUTH);
  CHECK(BFY_NOC_PORT_NORTH, EXP_PORT_NORTH);
}

static void check_control(void)
{
  printf("checking ID, CTRL, STATUS and ERR\n");
  CHECK(BFY_NOC_ID_OFFSET, EXP_NOC_REG_ID);
  CHECK(BFY_NOC_ID_RESET, EXP_NOC_ID_VALUE);

  CHECK(BFY_NOC_CTRL_OFFSET, EXP_NOC_REG_CTRL);
  FIELD(BFY_NOC_CTRL_RUN, 1, EXP_CTRL_RUN);
  FIELD(BFY_NOC_CTRL_MON_EN, 1, EXP_CTRL_MON_EN);
  FIELD(BFY_NOC_CTRL_MON_CLEAR, 1, EXP_CTRL_MON_CLEAR);
  FIELD(BFY_NOC_CTRL_IE_CHECK, 1, EXP_CTRL_IE_CHECK);
  FIELD(BFY_NOC_CTRL_IE_COLL, 1, EXP_CTRL_IE_COLL);
  FIELD(BFY_NOC_CTRL_IE_VIOL, 1, EXP_CTRL_IE_VIOL);
  /* RUN and MON_EN set at reset */
  CHECK(BFY_NOC_CTRL_RESET, (1ul << EXP_CTRL_RUN) | (1ul << EXP_CTRL_MON_EN));

  CHECK(BFY_NOC_STATUS_OFFSET, EXP_NOC_REG_STATUS);
  FIELD(BFY_NOC_STATUS_RUNNING, 1, EXP_STATUS_RUNNING);
  FIELD(BFY_NOC_STATUS_IDLE, 1, EXP_STATUS_IDLE);
  FIELD(BFY_NOC_STATUS_CHECK_BUSY, 1, EXP_STATUS_CHECK_BUSY);
  /* running and idle at reset */
  CHECK(BFY_NOC_STATUS_RESET, (1ul << EXP_STATUS_RUNNING) | (1ul << EXP_STATUS_IDLE));

  CHECK(BFY_NOC_ERR_OFFSET, EXP_NOC_REG_ERR);
  CHECK(BFY_NOC_ERR_RESET, 0);
  FIELD(BFY_NOC_ERR_CHECK, 1, EXP_ERR_CHECK);
  FIELD(BFY_NOC_ERR_COLL, 1, EXP_ERR_COLL);
}

static void check_info(void)
{
  printf("checking CHECK_INFO and COLL_INFO\n");
  CHECK(BFY_NOC_CHECK_INFO_OFFSET, EXP_NOC_REG_CHECK_INFO);
  CHECK(BFY_NOC_CHECK_INFO_RESET, 0);
  FIELD(BFY_NOC_CHECK_INFO_KIND, EXP_CHECK_KIND_W, 0);
  FIELD(BFY_NOC_CHECK_INFO_SLOT, EXP_NOC_SLOT_W, 8);
  FIELD(BFY_NOC_CHECK_INFO_NODE, EXP_NOC_NODE_W, 16);
  FIELD(BFY_NOC_CHECK_INFO_PORT, EXP_NOC_PORT_W, 20);
  FIELD(BFY_NOC_CHECK_INFO_CONN, EXP_NOC_CONN_W, 24);
  CHECK(BFY_NOC_CHECK_NONE, EXP_CHECK_NONE);
  CHECK(BFY_NOC_CHECK_COLLISION, EXP_CHECK_COLLISION);
  CHECK(BFY_NOC_CHECK_NO_REQUEST, EXP_CHECK_NO_REQUEST);
  CHECK(BFY_NOC_CHECK_NO_RESPONSE, EXP_CHECK_NO_RESPONSE);

  CHECK(BFY_NOC_COLL_INFO_OFFSET, EXP_NOC_REG_COLL_INFO);
  CHECK(BFY_NOC_COLL_INFO_RESET, 0);
  FIELD(BFY_NOC_COLL_INFO_NODE, EXP_NOC_NODE_W, 0);
  FIELD(BFY_NOC_COLL_INFO_PORT, EXP_NOC_PORT_W, 4);
}

static void check_schedule(void)
{
  static const unsigned long table_reset[BFY_NOC_NODE_COUNT][BFY_NOC_TABLE_WORDS] =
      BFY_NOC_TABLE_RESET_INIT;
  unsigned node;
  unsigned word;
  unsigned slot;
  char label[64];

  printf("checking PERIOD, CHAN_POS and TABLE\n");
  CHECK(BFY_NOC_PERIOD_OFFSET, EXP_NOC_REG_PERIOD);
  FIELD(BFY_NOC_PERIOD, EXP_NOC_PERIOD_W, 0);
  CHECK(BFY_NOC_PERIOD_MIN, 1);
  CHECK(BFY_NOC_PERIOD_MAX, EXP_NOC_SLOTS);
  CHECK(BFY_NOC_PERIOD_RESET, EXP_NOC_PERIOD_RESET);

  CHECK(BFY_NOC_CHAN_POS_OFFSET, EXP_NOC_REG_CHAN_POS);
  FIELD(BFY_NOC_CHAN_POS, EXP_NOC_CHAN_POS_W, 0);
  CHECK(BFY_NOC_CHAN_POS_MIN, EXP_NOC_CHAN_POS_MIN);
  CHECK(BFY_NOC_CHAN_POS_MAX, EXP_NOC_CHAN_POS_MAX);
  CHECK(BFY_NOC_CHAN_POS_RESET, EXP_NOC_CHAN_POS_RESET);

  CHECK(BFY_NOC_TABLE_BASE, EXP_NOC_REG_TABLE);
  CHECK(BFY_NOC_TABLE_SLOTS, EXP_NOC_SLOTS);
  CHECK(BFY_NOC_TABLE_WORDS, EXP_NOC_TABLE_WORDS);
  CHECK(BFY_NOC_TABLE_ENTRIES_PER_WORD, EXP_NOC_TABLE_ENTRIES_PER_WORD);
  CHECK(BFY_NOC_TABLE_ENTRY_W, EXP_NOC_ENTRY_W);
  CHECK(BFY_NOC_TABLE_ENTRY_W * BFY_NOC_TABLE_ENTRIES_PER_WORD, 32);
  CHECK(BFY_NOC_TABLE_VALID, 1ul << EXP_NOC_PEER_W);
  CHECK(BFY_NOC_TABLE_PEER_MASK, (1ul << EXP_NOC_PEER_W) - 1ul);
  CHECK(BFY_NOC_TABLE_ENTRY(5), (1ul << EXP_NOC_PEER_W) | 5ul);
  for (slot = 0; slot < BFY_NOC_TABLE_SLOTS; slot++) {
    snprintf(label, sizeof label, "BFY_NOC_TABLE_ENTRY_MASK(%u)", slot);
    check(label, BFY_NOC_TABLE_ENTRY_MASK(slot),
          field(EXP_NOC_ENTRY_W, EXP_NOC_ENTRY_W * (slot % EXP_NOC_TABLE_ENTRIES_PER_WORD)));
  }
  for (node = 0; node < BFY_NOC_NODE_COUNT; node++) {
    for (word = 0; word < BFY_NOC_TABLE_WORDS; word++) {
      snprintf(label, sizeof label, "BFY_NOC_TABLE_OFFSET(%u, %u)", node, word);
      check(label, BFY_NOC_TABLE_OFFSET(node, word),
            EXP_NOC_REG_TABLE + 4ul * (EXP_NOC_TABLE_WORDS * node + word));
      snprintf(label, sizeof label, "BFY_NOC_TABLE_RESET_INIT[%u][%u]", node, word);
      check(label, table_reset[node][word], exp_table_reset[node][word]);
    }
  }
  /* last table word below the bounds */
  CHECK(BFY_NOC_TABLE_OFFSET(BFY_NOC_NODE_COUNT - 1u, BFY_NOC_TABLE_WORDS - 1u) < EXP_NOC_REG_BOUND, 1);
}

static void check_monitor(void)
{
  static const unsigned long bound_reset[BFY_NOC_FLOW_COUNT] = BFY_NOC_BOUND_RESET_INIT;
  unsigned flow;
  char label[64];

  printf("checking VIOL_BITS, BOUND, MAXLAT and VIOL_CNT\n");
  CHECK(BFY_NOC_VIOL_BITS_BASE, EXP_NOC_REG_VIOL_BITS);
  CHECK(BFY_NOC_VIOL_BITS_COUNT, (EXP_NOC_NUM_FLOW + 31ul) / 32ul);
  CHECK(BFY_NOC_VIOL_BITS0_OFFSET, EXP_NOC_REG_VIOL_BITS);
  CHECK(BFY_NOC_VIOL_BITS1_OFFSET, EXP_NOC_REG_VIOL_BITS + 4ul);
  CHECK(BFY_NOC_VIOL_BITS_OFFSET(1), EXP_NOC_REG_VIOL_BITS + 4ul);
  CHECK(BFY_NOC_VIOL_BITS_RESET, 0);
  CHECK(BFY_NOC_VIOL_BITS_WORD(40), 1);
  CHECK(BFY_NOC_VIOL_BITS_BIT(40), 1ul << 8);

  CHECK(BFY_NOC_BOUND_BASE, EXP_NOC_REG_BOUND);
  FIELD(BFY_NOC_BOUND, EXP_NOC_LAT_W, 0);
  CHECK(BFY_NOC_MAXLAT_BASE, EXP_NOC_REG_MAXLAT);
  CHECK(BFY_NOC_MAXLAT_RESET, 0);
  FIELD(BFY_NOC_MAXLAT, EXP_NOC_LAT_W, 0);
  CHECK(BFY_NOC_VIOL_CNT_BASE, EXP_NOC_REG_VIOL_CNT);
  CHECK(BFY_NOC_VIOL_CNT_RESET, 0);
  FIELD(BFY_NOC_VIOL_CNT, EXP_NOC_VIOL_CNT_W, 0);
  for (flow = 0; flow < BFY_NOC_FLOW_COUNT; flow++) {
    snprintf(label, sizeof label, "BFY_NOC_BOUND_OFFSET(%u)", flow);
    check(label, BFY_NOC_BOUND_OFFSET(flow), EXP_NOC_REG_BOUND + 4ul * flow);
    snprintf(label, sizeof label, "BFY_NOC_MAXLAT_OFFSET(%u)", flow);
    check(label, BFY_NOC_MAXLAT_OFFSET(flow), EXP_NOC_REG_MAXLAT + 4ul * flow);
    snprintf(label, sizeof label, "BFY_NOC_VIOL_CNT_OFFSET(%u)", flow);
    check(label, BFY_NOC_VIOL_CNT_OFFSET(flow), EXP_NOC_REG_VIOL_CNT + 4ul * flow);
    snprintf(label, sizeof label, "BFY_NOC_BOUND_RESET_INIT[%u]", flow);
    check(label, bound_reset[flow], exp_bound_reset[flow]);
  }

  /* arrays must not overlap and must fit the 12-bit APB address */
  CHECK(BFY_NOC_BOUND_OFFSET(BFY_NOC_FLOW_COUNT - 1u) < EXP_NOC_REG_MAXLAT, 1);
  CHECK(BFY_NOC_MAXLAT_OFFSET(BFY_NOC_FLOW_COUNT - 1u) < EXP_NOC_REG_VIOL_CNT, 1);
  CHECK(BFY_NOC_VIOL_CNT_OFFSET(BFY_NOC_FLOW_COUNT - 1u) < 0x1000u, 1);
}

int main(void)
{
  check_mesh();
  check_control();
  check_info();
  check_schedule();
  check_monitor();
  printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
