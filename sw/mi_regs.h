/* =============================================================================
 * mi_regs.h : Marshal-INT register map for software
 * ============================================================================= */

#ifndef MI_REGS_H
#define MI_REGS_H

/* Field helpers: MASK is in place, SHIFT is the position of bit 0 */
#define MI_FIELD_GET(reg_value, field) (((reg_value) & field##_MASK) >> field##_SHIFT)
#define MI_FIELD_SET(field, value)     (((unsigned)(value) << field##_SHIFT) & field##_MASK)

/* =============================================================================
 * Sizes of the full-size build
 * ============================================================================= */
#define MI_NUM_STAGES      6u
#define MI_NUM_CONT        64u
#define MI_NUM_OPS         16u
#define MI_EM_BANKS        2u
#define MI_EM_ROWS         512u
#define MI_EM_WAYS         5u
#define MI_TCM_ENTRIES     64u
#define MI_ACT_PROGS       32u
#define MI_SAL_WORDS       16384u
#define MI_SAL_INSTRS      8u
#define MI_FW_RECORDS      65536u
#define MI_FW_HASH_SELS    12u
#define MI_NUM_QUEUES      64u
#define MI_NUM_LPORTS      8u
#define MI_NUM_COLLECTORS  4u
#define MI_PG_ENTRIES      64u
#define MI_PRS_BANKS       2u
#define MI_NUM_RAMS        31u
#define MI_TBL_WORDS       17u

/* =============================================================================
 * Block bases
 * ============================================================================= */
#define MI_BASE_GLOBAL     0x0000u
#define MI_BASE_RX         0x0100u
#define MI_BASE_TABLE      0x0300u
#define MI_BASE_TMD        0x0400u
#define MI_BASE_FW         0x0500u
#define MI_BASE_RPT        0x0600u
#define MI_BASE_COUNTERS   0x0800u
#define MI_BASE_ECC        0x0A00u
#define MI_BASE_STAGE      0x1000u
#define MI_STAGE_STRIDE    0x0100u
#define MI_BASE_PRS_BANK   0x2000u
#define MI_PRS_BANK_STRIDE 0x1000u

/* =============================================================================
 * Global registers
 * ============================================================================= */
#define MI_ID              0x0000u
#define MI_VERSION         0x0004u
#define MI_CTRL            0x0008u
#define MI_STATUS          0x000Cu
#define MI_IRQ_STATUS      0x0010u
#define MI_IRQ_ENABLE      0x0014u
#define MI_SCRUB_INTERVAL  0x0018u
#define MI_COUNTER_CLEAR   0x001Cu
#define MI_BANK_SWITCH     0x0020u
#define MI_ECC_UNCORR      0x0024u
#define MI_RUNT_LIMIT      0x0100u
#define MI_GIANT_LIMIT     0x0104u

#define MI_ID_VALUE                 0x4D494E54u
#define MI_VERSION_VALUE            0x00010000u
#define MI_SCRUB_INTERVAL_RESET     0x1000u
#define MI_SCRUB_INTERVAL_MIN       16u
#define MI_RUNT_LIMIT_RESET         60u
#define MI_GIANT_LIMIT_RESET        9216u

/* CTRL */
#define MI_CTRL_FW_ENABLE_SHIFT     0
#define MI_CTRL_FW_ENABLE_MASK      0x00000001u
#define MI_CTRL_RPT_ENABLE_SHIFT    1
#define MI_CTRL_RPT_ENABLE_MASK     0x00000002u
#define MI_CTRL_SCRUB_ENABLE_SHIFT  2
#define MI_CTRL_SCRUB_ENABLE_MASK   0x00000004u

/* STATUS */
#define MI_STATUS_SWEEP_BUSY_SHIFT      0
#define MI_STATUS_SWEEP_BUSY_MASK       0x00000001u
#define MI_STATUS_ACTIVE_BANK_SHIFT     1
#define MI_STATUS_ACTIVE_BANK_MASK      0x00000002u
#define MI_STATUS_SWITCH_PENDING_SHIFT  2
#define MI_STATUS_SWITCH_PENDING_MASK   0x00000004u
#define MI_STATUS_TABLE_BUSY_SHIFT      3
#define MI_STATUS_TABLE_BUSY_MASK       0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define MI_IRQ_ECC_CORR_SHIFT       0
#define MI_IRQ_ECC_CORR_MASK        0x00000001u
#define MI_IRQ_ECC_UNCORR_SHIFT     1
#define MI_IRQ_ECC_UNCORR_MASK      0x00000002u
#define MI_IRQ_PARSE_ERR_SHIFT      2
#define MI_IRQ_PARSE_ERR_MASK       0x00000004u
#define MI_IRQ_TRUNCATED_SHIFT      3
#define MI_IRQ_TRUNCATED_MASK       0x00000008u
#define MI_IRQ_RPT_DROP_SHIFT       4
#define MI_IRQ_RPT_DROP_MASK        0x00000010u
#define MI_IRQ_RX_ERR_SHIFT         5
#define MI_IRQ_RX_ERR_MASK          0x00000020u
#define MI_IRQ_ALL_MASK             0x0000003Fu

#define MI_SCRUB_INTERVAL_CYCLES_SHIFT 0
#define MI_SCRUB_INTERVAL_CYCLES_MASK  0x0000FFFFu
#define MI_COUNTER_CLEAR_ALL_SHIFT     0
#define MI_COUNTER_CLEAR_ALL_MASK      0x00000001u
#define MI_BANK_SWITCH_REQUEST_SHIFT   0
#define MI_BANK_SWITCH_REQUEST_MASK    0x00000001u
#define MI_RX_LIMIT_SHIFT              0
#define MI_RX_LIMIT_MASK               0x00003FFFu

/* ECC_UNCORR has one bit per RAM number */
#define MI_ECC_UNCORR_RAM(r)        (1u << (r))

/* =============================================================================
 * Table access registers
 * ============================================================================= */
#define MI_TBL_CMD            0x0300u
#define MI_TBL_INDEX          0x0304u
#define MI_TBL_STATUS         0x0308u
#define MI_TBL_WDATA(i)       (0x0340u + 4u * (unsigned)(i))
#define MI_TBL_RDATA(i)       (0x03A0u + 4u * (unsigned)(i))

/* TBL_CMD */
#define MI_TBL_CMD_OP_SHIFT         0
#define MI_TBL_CMD_OP_MASK          0x00000003u
#define MI_TBL_CMD_TABLE_SHIFT      4
#define MI_TBL_CMD_TABLE_MASK       0x000000F0u
#define MI_TBL_CMD_STAGE_SHIFT      8
#define MI_TBL_CMD_STAGE_MASK       0x00000700u

#define MI_TBL_OP_READ              0u
#define MI_TBL_OP_WRITE             1u

#define MI_TBL_INDEX_SHIFT          0
#define MI_TBL_INDEX_MASK           0x0001FFFFu

/* TBL_STATUS */
#define MI_TBL_STATUS_BUSY_SHIFT        0
#define MI_TBL_STATUS_BUSY_MASK         0x00000001u
#define MI_TBL_STATUS_DONE_SHIFT        1
#define MI_TBL_STATUS_DONE_MASK         0x00000002u
#define MI_TBL_STATUS_ECC_CORR_SHIFT    2
#define MI_TBL_STATUS_ECC_CORR_MASK     0x00000004u
#define MI_TBL_STATUS_ECC_UNCORR_SHIFT  3
#define MI_TBL_STATUS_ECC_UNCORR_MASK   0x00000008u
#define MI_TBL_STATUS_ERROR_SHIFT       4
#define MI_TBL_STATUS_ERROR_MASK        0x00000010u

/* Table codes */
#define MI_TABLE_EM                 0u
#define MI_TABLE_TCM                1u
#define MI_TABLE_TCM_RESULT         2u
#define MI_TABLE_ACTION             3u
#define MI_TABLE_SAL                4u
#define MI_TABLE_FW_RECORD          5u
#define MI_TABLE_FW_QUEUE           6u

#define MI_TBL_COMMAND(op, table, stage) \
  (MI_FIELD_SET(MI_TBL_CMD_OP, op) | MI_FIELD_SET(MI_TBL_CMD_TABLE, table) | \
   MI_FIELD_SET(MI_TBL_CMD_STAGE, stage))

/* =============================================================================
 * Table entry layouts
 * ============================================================================= */
/* Exact match: index and words */
#define MI_EM_INDEX_WAY_SHIFT       0
#define MI_EM_INDEX_WAY_MASK        0x00000007u
#define MI_EM_INDEX_ROW_SHIFT       7
#define MI_EM_INDEX_ROW_MASK        0x0000FF80u
#define MI_EM_INDEX_BANK_SHIFT      16
#define MI_EM_INDEX_BANK_MASK       0x00010000u
#define MI_EM_INDEX(bank, row, way) \
  (MI_FIELD_SET(MI_EM_INDEX_BANK, bank) | MI_FIELD_SET(MI_EM_INDEX_ROW, row) | \
   MI_FIELD_SET(MI_EM_INDEX_WAY, way))

#define MI_EM_WORD_KEY(k)           (k)        /* key word 0 is key bits 31:0 */
#define MI_EM_WORD_DATA(k)          (4u + (k)) /* action data word 0 is bits 31:0 */
#define MI_EM_WORD_CTRL             8u
#define MI_EM_CTRL_ACTION_SHIFT     0
#define MI_EM_CTRL_ACTION_MASK      0x0000001Fu
#define MI_EM_CTRL_VALID_SHIFT      31
#define MI_EM_CTRL_VALID_MASK       0x80000000u

/* Ternary entry */
#define MI_TCM_INDEX_MASK           0x0000003Fu
#define MI_TCM_WORD_VALUE(k)        (k)
#define MI_TCM_WORD_MASK(k)         (4u + (k))
#define MI_TCM_WORD_CTRL            8u
#define MI_TCM_CTRL_VALID_SHIFT     31
#define MI_TCM_CTRL_VALID_MASK      0x80000000u

/* Ternary result */
#define MI_TCM_RES_WORD_DATA(k)     (k)
#define MI_TCM_RES_WORD_ACTION      4u
#define MI_TCM_RES_ACTION_SHIFT     0
#define MI_TCM_RES_ACTION_MASK      0x0000001Fu

/* Action program: words 0 to 15 are operations, word 16 the SAL selector */
#define MI_ACT_INDEX_MASK           0x0000001Fu
#define MI_ACT_WORD_OP(k)           (k)
#define MI_ACT_WORD_SAL             16u
#define MI_ACT_SAL_INSTR_SHIFT      0
#define MI_ACT_SAL_INSTR_MASK       0x00000007u
#define MI_ACT_SAL_ENABLE_SHIFT     3
#define MI_ACT_SAL_ENABLE_MASK      0x00000008u

/* Operation word */
#define MI_OP_CODE_SHIFT            0
#define MI_OP_CODE_MASK             0x0000000Fu
#define MI_OP_DST_SHIFT             4
#define MI_OP_DST_MASK              0x000003F0u
#define MI_OP_A_SHIFT               10
#define MI_OP_A_MASK                0x0007FC00u
#define MI_OP_B_SHIFT               19
#define MI_OP_B_MASK                0x0FF80000u
#define MI_OP_PRED_SHIFT            28
#define MI_OP_PRED_MASK             0xF0000000u

#define MI_OPCODE_NOP               0u
#define MI_OPCODE_SET               1u
#define MI_OPCODE_COPY              2u
#define MI_OPCODE_ADD               3u
#define MI_OPCODE_SUB               4u
#define MI_OPCODE_SHL               5u
#define MI_OPCODE_SHR               6u
#define MI_OPCODE_MIN               7u
#define MI_OPCODE_MAX               8u
#define MI_OPCODE_CTRL              9u

/* Operand: bits 8:7 kind, 6:0 index */
#define MI_OPND_INDEX_SHIFT         0
#define MI_OPND_INDEX_MASK          0x0000007Fu
#define MI_OPND_KIND_SHIFT          7
#define MI_OPND_KIND_MASK           0x00000180u
#define MI_OPND_SRC                 0u
#define MI_OPND_DATA                1u
#define MI_OPND_IMM                 2u
#define MI_OPND_ZERO                3u
#define MI_OPND(kind, index) \
  (MI_FIELD_SET(MI_OPND_KIND, kind) | MI_FIELD_SET(MI_OPND_INDEX, index))

#define MI_PRED_ALWAYS              0u
#define MI_PRED_HIT                 1u
#define MI_PRED_MISS                2u
#define MI_PRED_BIT(n)              (8u + (n))

#define MI_OP_WORD(code, dst, a, b, pred) \
  (MI_FIELD_SET(MI_OP_CODE, code) | MI_FIELD_SET(MI_OP_DST, dst) | \
   MI_FIELD_SET(MI_OP_A, a) | MI_FIELD_SET(MI_OP_B, b) | MI_FIELD_SET(MI_OP_PRED, pred))

/* Stateful ALU register */
#define MI_SAL_INDEX_MASK           0x00003FFFu
#define MI_SAL_WORD_LO              0u
#define MI_SAL_WORD_HI              1u

/* Flow record: word 0 is record bits 31:0, word 1 bits 63:32 */
#define MI_FW_INDEX_MASK            0x0000FFFFu
#define MI_FW_WORD_LO               0u
#define MI_FW_WORD_HI               1u
#define MI_FW_LO_TIME_SHIFT         0
#define MI_FW_LO_TIME_MASK          0x3FFFFFFFu
#define MI_FW_LO_DEPTH_SHIFT        30 /* depth bucket bits 1:0 */
#define MI_FW_LO_DEPTH_MASK         0xC0000000u
#define MI_FW_HI_DEPTH_SHIFT        0  /* depth bucket bits 7:2 */
#define MI_FW_HI_DEPTH_MASK         0x0000003Fu
#define MI_FW_HI_LAT_SHIFT          6
#define MI_FW_HI_LAT_MASK           0x00003FC0u
#define MI_FW_HI_SIGNATURE_SHIFT    14
#define MI_FW_HI_SIGNATURE_MASK     0x3FFFC000u
#define MI_FW_HI_REFRESH_DUE_SHIFT  30
#define MI_FW_HI_REFRESH_DUE_MASK   0x40000000u
#define MI_FW_HI_VALID_SHIFT        31
#define MI_FW_HI_VALID_MASK         0x80000000u

/* Hysteresis entry */
#define MI_FWQ_INDEX_MASK           0x0000003Fu
#define MI_FWQ_WORD_HIGH            0u
#define MI_FWQ_WORD_LOW             1u
#define MI_FWQ_WORD_CTRL            2u
#define MI_FWQ_CTRL_HIGH32_SHIFT    0
#define MI_FWQ_CTRL_HIGH32_MASK     0x00000001u
#define MI_FWQ_CTRL_LOW32_SHIFT     1
#define MI_FWQ_CTRL_LOW32_MASK      0x00000002u
#define MI_FWQ_CTRL_DEPTH_SHIFT     2
#define MI_FWQ_CTRL_DEPTH_MASK      0x00000004u
#define MI_FWQ_CTRL_ENABLE_SHIFT    3
#define MI_FWQ_CTRL_ENABLE_MASK     0x00000008u
#define MI_FWQ_CTRL_STATE_SHIFT     4
#define MI_FWQ_CTRL_STATE_MASK      0x00000010u

/* =============================================================================
 * Telemetry registers
 * ============================================================================= */
#define MI_NODE_ID                  0x0400u
#define MI_QAVG_K                   0x0404u
#define MI_UTIL_K                   0x0408u
#define MI_UTIL_INTERVAL            0x040Cu
#define MI_TMD_USER_CONT            0x0410u
#define MI_REPORT_BITMAP            0x0414u
#define MI_SINK_PORTS               0x0418u
#define MI_MTU(p)                   (0x0420u + 4u * (unsigned)(p))

#define MI_QAVG_K_MASK              0x0000000Fu
#define MI_UTIL_K_MASK              0x0000000Fu
#define MI_UTIL_INTERVAL_MASK       0x00FFFFFFu
#define MI_UTIL_INTERVAL_RESET      0x10000u
#define MI_TMD_USER_CONT_MASK       0x0000003Fu
#define MI_TMD_USER_CONT_RESET      0x3Fu
#define MI_REPORT_BITMAP_MASK       0x0000FFFFu
#define MI_SINK_PORTS_MASK          0x000000FFu
#define MI_MTU_MASK                 0x00003FFFu
#define MI_MTU_RESET                9216u

/* =============================================================================
 * Flow watch registers
 * ============================================================================= */
#define MI_FW_HASH_SEL(i)           (0x0500u + 4u * (unsigned)(i))
#define MI_FW_LAT_SHIFT             0x0530u
#define MI_FW_DEPTH_SHIFT           0x0534u
#define MI_FW_LAT_DELTA             0x0538u
#define MI_FW_DEPTH_DELTA           0x053Cu
#define MI_FW_REFRESH               0x0540u
#define MI_FW_TIME_SHIFT            0x0544u

#define MI_FW_HASH_SEL_CONT_SHIFT   0
#define MI_FW_HASH_SEL_CONT_MASK    0x0000003Fu
#define MI_FW_HASH_SEL_VALID_SHIFT  31
#define MI_FW_HASH_SEL_VALID_MASK   0x80000000u
#define MI_FW_LAT_SHIFT_MASK        0x0000003Fu
#define MI_FW_DEPTH_SHIFT_MASK      0x0000001Fu
#define MI_FW_LAT_DELTA_MASK        0x000000FFu
#define MI_FW_DEPTH_DELTA_MASK      0x000000FFu
#define MI_FW_REFRESH_MASK          0x3FFFFFFFu
#define MI_FW_TIME_SHIFT_MASK       0x0000001Fu

/* =============================================================================
 * Report registers, collector c
 * ============================================================================= */
#define MI_RPT_STRIDE               0x0040u
#define MI_RPT_TEMPLATE(c, i)       (0x0600u + MI_RPT_STRIDE * (unsigned)(c) + 4u * (unsigned)(i))
#define MI_RPT_RATE(c)              (0x062Cu + MI_RPT_STRIDE * (unsigned)(c))
#define MI_RPT_BURST(c)             (0x0630u + MI_RPT_STRIDE * (unsigned)(c))
#define MI_RPT_SEQ(c)               (0x0634u + MI_RPT_STRIDE * (unsigned)(c))
#define MI_RPT_TEMPLATE_WORDS       11u
#define MI_RPT_BURST_MASK           0x000000FFu

/* =============================================================================
 * Counters
 * ============================================================================= */
#define MI_CNT_RX_FRAMES            0x0800u
#define MI_CNT_RX_SB_ERR            0x0804u
#define MI_CNT_RX_RUNT              0x0808u
#define MI_CNT_RX_GIANT             0x080Cu
#define MI_CNT_RX_BAD_KEEP          0x0810u
#define MI_CNT_RX_SOF_ABORT         0x0814u
#define MI_CNT_RX_DISCARD           0x0818u
#define MI_CNT_TRUNCATED            0x081Cu
#define MI_CNT_PARSE_ERR            0x0820u
#define MI_CNT_INSERTED             0x0824u
#define MI_CNT_HOP_EXCEEDED         0x0828u
#define MI_CNT_MTU_EXCEEDED         0x082Cu
#define MI_CNT_TEL_MISMATCH         0x0830u
#define MI_CNT_TX_FRAMES            0x0834u
#define MI_CNT_RPT_SENT             0x0838u
#define MI_CNT_RPT_DROP_TOKEN       0x083Cu
#define MI_CNT_RPT_DROP_FULL        0x0840u
#define MI_CNT_RPT_DROP_OFF         0x0844u
#define MI_CNT_SINK_STRIP           0x0848u
#define MI_CNT_SINK_ERR             0x084Cu
#define MI_CNT_EM_HIT(s)            (0x0880u + 16u * (unsigned)(s))
#define MI_CNT_EM_MISS(s)           (0x0884u + 16u * (unsigned)(s))
#define MI_CNT_TCM_HIT(s)           (0x0888u + 16u * (unsigned)(s))
#define MI_CNT_TCM_MISS(s)          (0x088Cu + 16u * (unsigned)(s))

/* =============================================================================
 * ECC log, RAM r
 * ============================================================================= */
#define MI_ECC_STRIDE               16u
#define MI_ECC_CORR(r)              (0x0A00u + MI_ECC_STRIDE * (unsigned)(r))
#define MI_ECC_UNCORR_COUNT(r)      (0x0A04u + MI_ECC_STRIDE * (unsigned)(r))
#define MI_ECC_ADDR(r)              (0x0A08u + MI_ECC_STRIDE * (unsigned)(r))
#define MI_ECC_INFO(r)              (0x0A0Cu + MI_ECC_STRIDE * (unsigned)(r))

#define MI_ECC_ADDR_MASK            0x0000FFFFu
#define MI_ECC_INFO_SYNDROME_SHIFT  0
#define MI_ECC_INFO_SYNDROME_MASK   0x000003FFu
#define MI_ECC_INFO_UNCORR_SHIFT    16
#define MI_ECC_INFO_UNCORR_MASK     0x00010000u

/* RAM numbers */
#define MI_RAMS_PER_STAGE           5u
#define MI_RAM_EM0(s)               (MI_RAMS_PER_STAGE * (unsigned)(s) + 0u)
#define MI_RAM_EM1(s)               (MI_RAMS_PER_STAGE * (unsigned)(s) + 1u)
#define MI_RAM_TCM_RES(s)           (MI_RAMS_PER_STAGE * (unsigned)(s) + 2u)
#define MI_RAM_ACT(s)               (MI_RAMS_PER_STAGE * (unsigned)(s) + 3u)
#define MI_RAM_SAL(s)               (MI_RAMS_PER_STAGE * (unsigned)(s) + 4u)
#define MI_RAM_FW                   (MI_RAMS_PER_STAGE * MI_NUM_STAGES)

/* =============================================================================
 * Stage registers, stage s
 * ============================================================================= */
#define MI_STAGE(s)                 (MI_BASE_STAGE + MI_STAGE_STRIDE * (unsigned)(s))
#define MI_STAGE_CTRL(s)            (MI_STAGE(s) + 0x00u)
#define MI_EM_KEY_SEL(s)            (MI_STAGE(s) + 0x04u)
#define MI_EM_KEY_MASK(s, k)        (MI_STAGE(s) + 0x08u + 4u * (unsigned)(k))
#define MI_TCM_KEY_SEL(s)           (MI_STAGE(s) + 0x18u)
#define MI_TCM_KEY_MASK(s, k)       (MI_STAGE(s) + 0x1Cu + 4u * (unsigned)(k))
#define MI_SAL_CTRL(s)              (MI_STAGE(s) + 0x2Cu)
#define MI_DEFAULT_ACTION(s)        (MI_STAGE(s) + 0x30u)
#define MI_DEFAULT_DATA(s, k)       (MI_STAGE(s) + 0x34u + 4u * (unsigned)(k))
#define MI_SAL_INSTR(s, i)          (MI_STAGE(s) + 0x80u + 8u * (unsigned)(i))
#define MI_SAL_INSTR_H(s, i)        (MI_STAGE(s) + 0x84u + 8u * (unsigned)(i))

#define MI_STAGE_CTRL_ENABLE_SHIFT  0
#define MI_STAGE_CTRL_ENABLE_MASK   0x00000001u

/* EM_KEY_SEL and TCM_KEY_SEL: source word k at bit 8k */
#define MI_KEY_SEL_SHIFT(k)         (8u * (unsigned)(k))
#define MI_KEY_SEL_WORD_MASK        0x0000007Fu

#define MI_SAL_CTRL_INDEX_SHIFT     0
#define MI_SAL_CTRL_INDEX_MASK      0x0000007Fu
#define MI_SAL_CTRL_DST_SHIFT       16
#define MI_SAL_CTRL_DST_MASK        0x003F0000u
#define MI_SAL_CTRL_OUT_EN_SHIFT    22
#define MI_SAL_CTRL_OUT_EN_MASK     0x00400000u
#define MI_SAL_CTRL_PRED_BIT_SHIFT  24
#define MI_SAL_CTRL_PRED_BIT_MASK   0x07000000u
#define MI_SAL_CTRL_PRED_EN_SHIFT   27
#define MI_SAL_CTRL_PRED_EN_MASK    0x08000000u

#define MI_DEFAULT_ACTION_MASK      0x0000001Fu

/* SAL instruction, 44 bits: SAL_INSTR holds bits 31:0, SAL_INSTR_H bits 43:32 */
#define MI_SAL_CMP_OPND_SHIFT       0
#define MI_SAL_CMP_OPND_MASK        0x000001FFull
#define MI_SAL_CMP_SHIFT            9
#define MI_SAL_CMP_MASK             0x00000E00ull
#define MI_SAL_LO_OPND_SHIFT        12
#define MI_SAL_LO_OPND_MASK         0x001FF000ull
#define MI_SAL_LO_TRUE_SHIFT        21
#define MI_SAL_LO_TRUE_MASK         0x00E00000ull
#define MI_SAL_LO_FALSE_SHIFT       24
#define MI_SAL_LO_FALSE_MASK        0x07000000ull
#define MI_SAL_HI_OPND_SHIFT        27
#define MI_SAL_HI_OPND_MASK         0x0FF8000000ull
#define MI_SAL_HI_TRUE_SHIFT        36
#define MI_SAL_HI_TRUE_MASK         0x7000000000ull
#define MI_SAL_HI_FALSE_SHIFT       39
#define MI_SAL_HI_FALSE_MASK        0x38000000000ull
#define MI_SAL_OUT_SEL_SHIFT        42
#define MI_SAL_OUT_SEL_MASK         0xC0000000000ull

#define MI_SAL_CMP_TRUE             0u
#define MI_SAL_CMP_EQ               1u
#define MI_SAL_CMP_NE               2u
#define MI_SAL_CMP_LT               3u
#define MI_SAL_CMP_GE               4u
#define MI_SAL_CMP_GT               5u
#define MI_SAL_CMP_LE               6u
#define MI_SAL_CMP_FALSE            7u

#define MI_SAL_UPD_KEEP             0u
#define MI_SAL_UPD_SET              1u
#define MI_SAL_UPD_ADD              2u
#define MI_SAL_UPD_SUB              3u
#define MI_SAL_UPD_MIN              4u
#define MI_SAL_UPD_MAX              5u
#define MI_SAL_UPD_ZERO             6u

#define MI_SAL_OUT_OLD_LO           0u
#define MI_SAL_OUT_NEW_LO           1u
#define MI_SAL_OUT_OLD_HI           2u
#define MI_SAL_OUT_NEW_HI           3u

/* =============================================================================
 * Parse bank registers, bank b
 * ============================================================================= */
#define MI_PRS_BANK(b)              (MI_BASE_PRS_BANK + MI_PRS_BANK_STRIDE * (unsigned)(b))
#define MI_PG_STRIDE                32u
#define MI_PG_KEY(b, e)             (MI_PRS_BANK(b) + MI_PG_STRIDE * (unsigned)(e) + 0x00u)
#define MI_PG_KEYX(b, e)            (MI_PRS_BANK(b) + MI_PG_STRIDE * (unsigned)(e) + 0x04u)
#define MI_PG_MASK(b, e)            (MI_PRS_BANK(b) + MI_PG_STRIDE * (unsigned)(e) + 0x08u)
#define MI_PG_MASKX(b, e)           (MI_PRS_BANK(b) + MI_PG_STRIDE * (unsigned)(e) + 0x0Cu)
#define MI_PG_NEXT(b, e)            (MI_PRS_BANK(b) + MI_PG_STRIDE * (unsigned)(e) + 0x10u)
#define MI_PG_LEN(b, e)             (MI_PRS_BANK(b) + MI_PG_STRIDE * (unsigned)(e) + 0x14u)
#define MI_CMAP(b, c)               (MI_PRS_BANK(b) + 0x800u + 4u * (unsigned)(c))
#define MI_PRS_INIT(b)              (MI_PRS_BANK(b) + 0x900u)
#define MI_PRS_SHIM_PORT(b)         (MI_PRS_BANK(b) + 0x904u)
#define MI_PRS_SHIM_DSCP(b)         (MI_PRS_BANK(b) + 0x908u)

/* PG_KEYX and PG_MASKX */
#define MI_PG_X_STATE_SHIFT         0
#define MI_PG_X_STATE_MASK          0x000000FFu
#define MI_PG_X_PORT_SHIFT          8
#define MI_PG_X_PORT_MASK           0x00000100u
#define MI_PG_X_DSCP_SHIFT          9
#define MI_PG_X_DSCP_MASK           0x00000200u
#define MI_PG_KEYX_VALID_SHIFT      31
#define MI_PG_KEYX_VALID_MASK       0x80000000u

/* PG_NEXT */
#define MI_PG_NEXT_STATE_SHIFT      0
#define MI_PG_NEXT_STATE_MASK       0x000000FFu
#define MI_PG_NEXT_KEY_OFF_SHIFT    8
#define MI_PG_NEXT_KEY_OFF_MASK     0x0000FF00u
#define MI_PG_NEXT_LEN_OFF_SHIFT    16
#define MI_PG_NEXT_LEN_OFF_MASK     0x00FF0000u
#define MI_PG_NEXT_INST_SHIFT       24
#define MI_PG_NEXT_INST_MASK        0x0F000000u
#define MI_PG_NEXT_CLASS_SHIFT      28
#define MI_PG_NEXT_CLASS_MASK       0x70000000u

/* PG_LEN */
#define MI_PG_LEN_BASE_SHIFT        0
#define MI_PG_LEN_BASE_MASK         0x000000FFu
#define MI_PG_LEN_MASK_SHIFT        8
#define MI_PG_LEN_MASK_MASK         0x0000FF00u
#define MI_PG_LEN_SHIFT_SHIFT       16
#define MI_PG_LEN_SHIFT_MASK        0x00070000u
#define MI_PG_LEN_SCALE_SHIFT       20
#define MI_PG_LEN_SCALE_MASK        0x00700000u

/* CMAP */
#define MI_CMAP_BYTE_MASK_SHIFT     0
#define MI_CMAP_BYTE_MASK_MASK      0x0000000Fu
#define MI_CMAP_WORD_SHIFT          4
#define MI_CMAP_WORD_MASK           0x000003F0u
#define MI_CMAP_INST_SHIFT          10
#define MI_CMAP_INST_MASK           0x00003C00u
#define MI_CMAP_VALID_SHIFT         31
#define MI_CMAP_VALID_MASK          0x80000000u

/* PRS_INIT, PRS_SHIM_PORT, PRS_SHIM_DSCP */
#define MI_PRS_INIT_STATE_SHIFT     0
#define MI_PRS_INIT_STATE_MASK      0x000000FFu
#define MI_PRS_INIT_KEY_OFF_SHIFT   8
#define MI_PRS_INIT_KEY_OFF_MASK    0x0000FF00u
#define MI_PRS_INIT_LEN_OFF_SHIFT   16
#define MI_PRS_INIT_LEN_OFF_MASK    0x00FF0000u
#define MI_PRS_SHIM_PORT_MASK       0x0000FFFFu
#define MI_PRS_SHIM_DSCP_VALUE_SHIFT 0
#define MI_PRS_SHIM_DSCP_VALUE_MASK 0x0000003Fu
#define MI_PRS_SHIM_DSCP_MASK_SHIFT 8
#define MI_PRS_SHIM_DSCP_MASK_MASK  0x00003F00u

/* Header classes */
#define MI_HC_OTHER                 0u
#define MI_HC_IPV4                  1u
#define MI_HC_IPV6                  2u
#define MI_HC_UDP                   3u
#define MI_HC_TCP                   4u
#define MI_HC_SHIM                  5u

/* Source space words above the containers */
#define MI_SRC_MD_PORTS             64u
#define MI_SRC_MD_QID               65u
#define MI_SRC_MD_ENQ_DEPTH         66u
#define MI_SRC_MD_DEQ_DEPTH         67u
#define MI_SRC_MD_IG_TS_HI          68u
#define MI_SRC_MD_IG_TS_LO          69u
#define MI_SRC_MD_LENGTH            70u
#define MI_SRC_MD_STATUS            71u
#define MI_SRC_MD_HDR_VALID         72u
#define MI_SRC_MD_HDR_OFF(n)        (73u + (unsigned)(n))
#define MI_SRC_MD_SHIM              77u
#define MI_SRC_MD_TEL0              78u
#define MI_SRC_MD_TEL1              79u
#define MI_SRC_MD_CTRL              80u

/* Control word (MD_CTRL) fields */
#define MI_MD_CTRL_PRED_MASK        0x000000FFu
#define MI_MD_CTRL_COLLECTOR_SHIFT  8
#define MI_MD_CTRL_COLLECTOR_MASK   0x00000300u
#define MI_MD_CTRL_INS_DISABLE_MASK 0x00000400u
#define MI_MD_CTRL_FW_ENABLE_MASK   0x00000800u
#define MI_MD_CTRL_SINK_MASK        0x00001000u

/* Report header word 0 */
#define MI_RPT_HDR_VERSION_SHIFT    28
#define MI_RPT_HDR_VERSION          2u
#define MI_RPT_HDR_REASONS_SHIFT    16
#define MI_RPT_HDR_REASONS_MASK     0x0FFF0000u
#define MI_RPT_HDR_WORDS_SHIFT      12
#define MI_RPT_HDR_WORDS_MASK       0x0000F000u
#define MI_RPT_HDR_CLONE_MASK       0x000007FFu
#define MI_RPT_REASON_SINK          (1u << 7)

#endif /* MI_REGS_H */
