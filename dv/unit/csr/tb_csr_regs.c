/* =============================================================================
 * tb_csr_regs.c : register header values for the configuration testbench
 * ============================================================================= */

#include <string.h>

#include "mi_regs.h"

typedef struct {
  const char *name;
  unsigned long long value;
} header_entry_t;

static const header_entry_t header_entries[] = {
    {"ID", MI_ID},
    {"VERSION", MI_VERSION},
    {"CTRL", MI_CTRL},
    {"STATUS", MI_STATUS},
    {"IRQ_STATUS", MI_IRQ_STATUS},
    {"IRQ_ENABLE", MI_IRQ_ENABLE},
    {"SCRUB_INTERVAL", MI_SCRUB_INTERVAL},
    {"COUNTER_CLEAR", MI_COUNTER_CLEAR},
    {"BANK_SWITCH", MI_BANK_SWITCH},
    {"ECC_UNCORR", MI_ECC_UNCORR},
    {"RUNT_LIMIT", MI_RUNT_LIMIT},
    {"GIANT_LIMIT", MI_GIANT_LIMIT},
    {"ID_VALUE", MI_ID_VALUE},
    {"VERSION_VALUE", MI_VERSION_VALUE},
    {"SCRUB_INTERVAL_RESET", MI_SCRUB_INTERVAL_RESET},
    {"CTRL_FW_ENABLE", MI_CTRL_FW_ENABLE_MASK},
    {"CTRL_RPT_ENABLE", MI_CTRL_RPT_ENABLE_MASK},
    {"CTRL_SCRUB_ENABLE", MI_CTRL_SCRUB_ENABLE_MASK},
    {"STATUS_SWEEP_BUSY", MI_STATUS_SWEEP_BUSY_MASK},
    {"STATUS_ACTIVE_BANK", MI_STATUS_ACTIVE_BANK_MASK},
    {"STATUS_SWITCH_PENDING", MI_STATUS_SWITCH_PENDING_MASK},
    {"STATUS_TABLE_BUSY", MI_STATUS_TABLE_BUSY_MASK},
    {"IRQ_ECC_CORR", MI_IRQ_ECC_CORR_MASK},
    {"IRQ_ECC_UNCORR", MI_IRQ_ECC_UNCORR_MASK},
    {"IRQ_PARSE_ERR", MI_IRQ_PARSE_ERR_MASK},
    {"IRQ_TRUNCATED", MI_IRQ_TRUNCATED_MASK},
    {"IRQ_RPT_DROP", MI_IRQ_RPT_DROP_MASK},
    {"IRQ_RX_ERR", MI_IRQ_RX_ERR_MASK},
    {"TBL_CMD", MI_TBL_CMD},
    {"TBL_INDEX", MI_TBL_INDEX},
    {"TBL_STATUS", MI_TBL_STATUS},
    {"TBL_WDATA0", MI_TBL_WDATA(0)},
    {"TBL_WDATA16", MI_TBL_WDATA(16)},
    {"TBL_RDATA0", MI_TBL_RDATA(0)},
    {"TBL_RDATA16", MI_TBL_RDATA(16)},
    {"TBL_WORDS", MI_TBL_WORDS},
    {"TBL_CMD_WRITE_EM_S5", MI_TBL_COMMAND(MI_TBL_OP_WRITE, MI_TABLE_EM, 5)},
    {"TBL_CMD_READ_FWQ", MI_TBL_COMMAND(MI_TBL_OP_READ, MI_TABLE_FW_QUEUE, 0)},
    {"TBL_STATUS_BUSY", MI_TBL_STATUS_BUSY_MASK},
    {"TBL_STATUS_DONE", MI_TBL_STATUS_DONE_MASK},
    {"TBL_STATUS_ECC_CORR", MI_TBL_STATUS_ECC_CORR_MASK},
    {"TBL_STATUS_ECC_UNCORR", MI_TBL_STATUS_ECC_UNCORR_MASK},
    {"TBL_STATUS_ERROR", MI_TBL_STATUS_ERROR_MASK},
    {"TABLE_EM", MI_TABLE_EM},
    {"TABLE_TCM", MI_TABLE_TCM},
    {"TABLE_TCM_RESULT", MI_TABLE_TCM_RESULT},
    {"TABLE_ACTION", MI_TABLE_ACTION},
    {"TABLE_SAL", MI_TABLE_SAL},
    {"TABLE_FW_RECORD", MI_TABLE_FW_RECORD},
    {"TABLE_FW_QUEUE", MI_TABLE_FW_QUEUE},
    {"EM_INDEX_1_511_4", MI_EM_INDEX(1, 511, 4)},
    {"CNT_RX_FRAMES", MI_CNT_RX_FRAMES},
    {"CNT_RPT_DROP_OFF", MI_CNT_RPT_DROP_OFF},
    {"CNT_SINK_STRIP", MI_CNT_SINK_STRIP},
    {"CNT_SINK_ERR", MI_CNT_SINK_ERR},
    {"SINK_PORTS", MI_SINK_PORTS},
    {"SINK_PORTS_MASK", MI_SINK_PORTS_MASK},
    {"CNT_EM_HIT0", MI_CNT_EM_HIT(0)},
    {"CNT_TCM_MISS5", MI_CNT_TCM_MISS(5)},
    {"ECC_CORR0", MI_ECC_CORR(0)},
    {"ECC_INFO30", MI_ECC_INFO(30)},
    {"ECC_INFO_UNCORR", MI_ECC_INFO_UNCORR_MASK},
    {"RAM_FW", MI_RAM_FW},
    {"NUM_RAMS", MI_NUM_RAMS},
    {"STAGE_CTRL1", MI_STAGE_CTRL(1)},
    {"SAL_INSTR_H_2_7", MI_SAL_INSTR_H(2, 7)},
    {"PG_LEN_1_63", MI_PG_LEN(1, 63)},
    {"CMAP_0_63", MI_CMAP(0, 63)},
    {"PRS_SHIM_DSCP1", MI_PRS_SHIM_DSCP(1)},
    {"RPT_SEQ3", MI_RPT_SEQ(3)},
    {"MTU7", MI_MTU(7)},
    {"FW_TIME_SHIFT", MI_FW_TIME_SHIFT},
    {"SAL_OUT_SEL", (unsigned long long)MI_SAL_OUT_SEL_MASK},
    {"FW_HI_SIGNATURE", MI_FW_HI_SIGNATURE_MASK},
};

#ifdef __cplusplus
extern "C" long long tb_csr_header_value(const char *name);
#endif

/* Value of a header entry, or -1 for a name the table does not hold */
long long tb_csr_header_value(const char *name) {
  size_t i;
  for (i = 0; i < sizeof(header_entries) / sizeof(header_entries[0]); i++) {
    if (strcmp(header_entries[i].name, name) == 0) {
      return (long long)header_entries[i].value;
    }
  }
  return -1;
}
