/* ------------------------------------------------------------------------- */
/* mi_model_int.h : reference model state and shared helpers                 */
/* ------------------------------------------------------------------------- */
#ifndef MI_MODEL_INT_H
#define MI_MODEL_INT_H

#include <stdint.h>

#include "mi_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================= */
/* Sizes                                                                     */
/* ========================================================================= */

/* MI_REDUCED gives the sizes of the reduced build of rtl/mi_pkg.sv */
#ifdef MI_REDUCED
#define MI_STAGES       1
#define MI_CONTS        16
#define MI_EM_ROWS      16
#define MI_TCM_ENTRIES  8
#define MI_PROGS        8
#define MI_OPS          4
#define MI_SAL_REGS     64
#define MI_FW_RECORDS   256
#define MI_PG_ENTRIES   16
#define MI_PARSE_STEPS  6
#define MI_HDRS         8
#define MI_RPT_FIFO     16
#define MI_DL_BEATS     64
#define MI_HRF_DEPTH    64
#define MI_SIDE_DEPTH   16
#else
#define MI_STAGES       6
#define MI_CONTS        64
#define MI_EM_ROWS      512
#define MI_TCM_ENTRIES  64
#define MI_PROGS        32
#define MI_OPS          16
#define MI_SAL_REGS     16384
#define MI_FW_RECORDS   65536
#define MI_PG_ENTRIES   64
#define MI_PARSE_STEPS  12
#define MI_HDRS         16
#define MI_RPT_FIFO     32
#define MI_DL_BEATS     256
#define MI_HRF_DEPTH    128
#define MI_SIDE_DEPTH   64
#endif

/* The last three sizes are not modelled and serve the testbench's check of
 * the model against mi_pkg */

/* Source words from MI_CONTS to MI_MD_BASE - 1 read as zero */
#define MI_MD_BASE      64
#define MI_WINDOW       256
#define MI_EM_BANKS     2
#define MI_EM_WAYS      5
#define MI_SAL_INSTRS   8
#define MI_FW_HASH_SELS 12
#define MI_FW_PER_WORD  4
#define MI_QUEUES       64
#define MI_PORTS        8
#define MI_COLLECTORS   4
#define MI_TEMPLATE_WORDS 11
#define MI_TBL_WORDS    17
#define MI_MD_WORDS     17
#define MI_MAX_MD       12
#define MI_UTIL_HISTORY 65536
#define MI_MAX_BYTES    (MI_MAX_BEATS * 128)
#define MI_MAX_LENGTH   16383
#define MI_SHIM_BYTES   4
#define MI_TEL_BYTES    8
#define MI_BLOCK_MIN    3

#define MI_EM_POLY0 0x04C11DB7u
#define MI_EM_POLY1 0x1EDC6F41u

/* ========================================================================= */
/* Register map                                                              */
/* ========================================================================= */

#define MI_REG_ID             0x0000u
#define MI_REG_VERSION        0x0004u
#define MI_REG_CTRL           0x0008u
#define MI_REG_STATUS         0x000Cu
#define MI_REG_IRQ_STATUS     0x0010u
#define MI_REG_IRQ_ENABLE     0x0014u
#define MI_REG_SCRUB_INTERVAL 0x0018u
#define MI_REG_COUNTER_CLEAR  0x001Cu
#define MI_REG_BANK_SWITCH    0x0020u
#define MI_REG_ECC_UNCORR     0x0024u
#define MI_REG_RUNT_LIMIT     0x0100u
#define MI_REG_GIANT_LIMIT    0x0104u
#define MI_REG_TBL_CMD        0x0300u
#define MI_REG_TBL_INDEX      0x0304u
#define MI_REG_TBL_STATUS     0x0308u
#define MI_REG_TBL_WDATA      0x0340u
#define MI_REG_TBL_RDATA      0x03A0u
#define MI_REG_NODE_ID        0x0400u
#define MI_REG_QAVG_K         0x0404u
#define MI_REG_UTIL_K         0x0408u
#define MI_REG_UTIL_INTERVAL  0x040Cu
#define MI_REG_TMD_USER_CONT  0x0410u
#define MI_REG_REPORT_BITMAP  0x0414u
#define MI_REG_SINK_PORTS     0x0418u
#define MI_REG_MTU            0x0420u
#define MI_REG_FW_HASH_SEL    0x0500u
#define MI_REG_FW_LAT_SHIFT   0x0530u
#define MI_REG_FW_DEPTH_SHIFT 0x0534u
#define MI_REG_FW_LAT_DELTA   0x0538u
#define MI_REG_FW_DEPTH_DELTA 0x053Cu
#define MI_REG_FW_REFRESH     0x0540u
#define MI_REG_FW_TIME_SHIFT  0x0544u
#define MI_REG_RPT_BASE       0x0600u
#define MI_REG_RPT_STRIDE     0x0040u
#define MI_RPT_TEMPLATE       0x00u
#define MI_RPT_RATE           0x2Cu
#define MI_RPT_BURST          0x30u
#define MI_RPT_SEQ            0x34u
#define MI_REG_COUNTERS       0x0800u
#define MI_REG_STAGE_COUNTERS 0x0880u
#define MI_REG_ECC_LOG        0x0A00u
#define MI_REG_STAGE_BASE     0x1000u
#define MI_REG_STAGE_STRIDE   0x0100u
#define MI_STG_CTRL           0x00u
#define MI_STG_EM_KEY_SEL     0x04u
#define MI_STG_EM_KEY_MASK    0x08u
#define MI_STG_TCM_KEY_SEL    0x18u
#define MI_STG_TCM_KEY_MASK   0x1Cu
#define MI_STG_SAL_CTRL       0x2Cu
#define MI_STG_DEFAULT_ACTION 0x30u
#define MI_STG_DEFAULT_DATA   0x34u
#define MI_STG_SAL_INSTR      0x80u
#define MI_REG_BANK_BASE      0x2000u
#define MI_REG_BANK_STRIDE    0x1000u
#define MI_BNK_CMAP           0x800u
#define MI_BNK_PRS_INIT       0x900u
#define MI_BNK_SHIM_PORT      0x904u
#define MI_BNK_SHIM_DSCP      0x908u

/* Writable bits of PG_NEXT and CMAP, whose instance fields have one bit
 * less in the reduced build */
#ifdef MI_REDUCED
#define MI_PG_NEXT_MASK       0x77FFFFFFu
#define MI_CMAP_MASK          0x80001FFFu
#else
#define MI_PG_NEXT_MASK       0x7FFFFFFFu
#define MI_CMAP_MASK          0x80003FFFu
#endif

#define MI_ID_VALUE      0x4D494E54u
#define MI_VERSION_VALUE 0x00010000u
#define MI_RAMS          31

/* Faults left in RAM words at once. The flow watch unit testbench leaves
 * thousands in flow-record words that no frame reads again. */
#define MI_FAULTS        8192

/* RAM numbers of the ECC log */
#define MI_RAM_EM(stage, bank) (5 * (stage) + (bank))
#define MI_RAM_TCM(stage)      (5 * (stage) + 2)
#define MI_RAM_ACT(stage)      (5 * (stage) + 3)
#define MI_RAM_SAL(stage)      (5 * (stage) + 4)
#define MI_RAM_FLOW            30

/* Counter numbers, in address order from 0x0800 */
enum {
  MI_CNT_RX_FRAMES = 0,
  MI_CNT_RX_SB_ERR,
  MI_CNT_RX_RUNT,
  MI_CNT_RX_GIANT,
  MI_CNT_RX_BAD_KEEP,
  MI_CNT_RX_SOF_ABORT,
  MI_CNT_RX_DISCARD,
  MI_CNT_TRUNCATED,
  MI_CNT_PARSE_ERR,
  MI_CNT_INSERTED,
  MI_CNT_HOP_EXCEEDED,
  MI_CNT_MTU_EXCEEDED,
  MI_CNT_TEL_MISMATCH,
  MI_CNT_TX_FRAMES,
  MI_CNT_RPT_SENT,
  MI_CNT_RPT_DROP_TOKEN,
  MI_CNT_RPT_DROP_FULL,
  MI_CNT_RPT_DROP_OFF,
  MI_CNT_SINK_STRIP,
  MI_CNT_SINK_ERR,
  MI_COUNTERS
};

/* IRQ_STATUS bits */
#define MI_IRQ_ECC_CORR    0x01u
#define MI_IRQ_ECC_UNCORR  0x02u
#define MI_IRQ_PARSE_ERR   0x04u
#define MI_IRQ_TRUNCATED   0x08u
#define MI_IRQ_RPT_DROP    0x10u
#define MI_IRQ_RX_ERR      0x20u

/* Header classes */
enum {
  MI_CLASS_OTHER = 0,
  MI_CLASS_IPV4  = 1,
  MI_CLASS_IPV6  = 2,
  MI_CLASS_UDP   = 3,
  MI_CLASS_TCP   = 4,
  MI_CLASS_SHIM  = 5,
  MI_CLASS_TEL   = 6
};

/* Metadata word numbers in the source space */
enum {
  MI_MD_PORTS     = 64,
  MI_MD_QID       = 65,
  MI_MD_ENQ_DEPTH = 66,
  MI_MD_DEQ_DEPTH = 67,
  MI_MD_IG_TS_HI  = 68,
  MI_MD_IG_TS_LO  = 69,
  MI_MD_LENGTH    = 70,
  MI_MD_STATUS    = 71,
  MI_MD_HDR_VALID = 72,
  MI_MD_HDR_OFF0  = 73,
  MI_MD_SHIM      = 77,
  MI_MD_TEL0      = 78,
  MI_MD_TEL1      = 79,
  MI_MD_CTRL      = 80
};

/* Control word fields */
#define MI_CTRL_WORD_MASK   0x1FFFu
#define MI_CTRL_INS_DISABLE 0x400u
#define MI_CTRL_FW_ENABLE   0x800u
#define MI_CTRL_SINK        0x1000u

/* CTRL register fields */
#define MI_CTRL_FW    0x1u
#define MI_CTRL_RPT   0x2u
#define MI_CTRL_SCRUB 0x4u

/* ========================================================================= */
/* State                                                                     */
/* ========================================================================= */

typedef struct {
  uint32_t key;
  uint32_t keyx;
  uint32_t mask;
  uint32_t maskx;
  uint32_t next;
  uint32_t len;
} mi_pg_entry_t;

typedef struct {
  mi_pg_entry_t pg[MI_PG_ENTRIES];
  uint32_t      cmap[MI_CONTS];
  uint32_t      init;
  uint32_t      shim_port;
  uint32_t      shim_dscp;
} mi_bank_t;

typedef struct {
  uint32_t key[4];
  uint32_t data[4];
  uint32_t action;
  uint32_t valid;
} mi_em_entry_t;

typedef struct {
  uint32_t value[4];
  uint32_t mask[4];
  uint32_t valid;
  uint32_t data[4];
  uint32_t action;
} mi_tcm_entry_t;

typedef struct {
  uint32_t ops[MI_OPS];
  uint32_t sal;
} mi_prog_t;

typedef struct {
  uint32_t      ctrl;
  uint32_t      em_sel;
  uint32_t      em_mask[4];
  uint32_t      tcm_sel;
  uint32_t      tcm_mask[4];
  uint32_t      sal_ctrl;
  uint32_t      default_action;
  uint32_t      default_data[4];
  uint32_t      sal_lo[MI_SAL_INSTRS];
  uint32_t      sal_hi[MI_SAL_INSTRS];
  uint32_t      em_hit;
  uint32_t      em_miss;
  uint32_t      tcm_hit;
  uint32_t      tcm_miss;
  mi_em_entry_t em[MI_EM_BANKS][MI_EM_ROWS][MI_EM_WAYS];
  mi_tcm_entry_t tcm[MI_TCM_ENTRIES];
  mi_prog_t     prog[MI_PROGS];
  uint64_t      sal[MI_SAL_REGS];
} mi_stage_t;

typedef struct {
  uint64_t high;
  uint64_t low;
  uint32_t metric;
  uint32_t enable;
  uint32_t state;
} mi_hyst_t;

typedef struct {
  uint32_t templ[MI_TEMPLATE_WORDS];
  uint32_t rate;
  uint32_t burst;
  uint32_t seq;
} mi_collector_t;

/* A corrupted RAM word as the testbench left it */
typedef struct {
  int      ram;
  uint32_t loc;
  int      flips;
  uint32_t syndrome;
  uint64_t raw_xor;
} mi_fault_t;

typedef struct {
  /* global */
  uint32_t ctrl;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t scrub_interval;
  uint32_t runt_limit;
  uint32_t giant_limit;
  uint32_t active_bank;

  /* indirect access */
  uint32_t tbl_index;
  uint32_t tbl_status;
  uint32_t tbl_wdata[MI_TBL_WORDS];
  uint32_t tbl_rdata[MI_TBL_WORDS];

  /* commands held pending until the caller completes them */
  uint32_t hold_commands;
  uint32_t tbl_pending;
  uint32_t tbl_status_done;
  uint32_t switch_pending;

  /* telemetry */
  uint32_t node_id;
  uint32_t qavg_k;
  uint32_t util_k;
  uint32_t util_interval;
  uint32_t user_cont;
  uint32_t report_bitmap;
  uint32_t sink_ports;
  uint32_t mtu[MI_PORTS];

  /* flow watch */
  uint32_t fw_hash_sel[MI_FW_HASH_SELS];
  uint32_t fw_lat_shift;
  uint32_t fw_depth_shift;
  uint32_t fw_lat_delta;
  uint32_t fw_depth_delta;
  uint32_t fw_refresh;
  uint32_t fw_time_shift;

  mi_collector_t collector[MI_COLLECTORS];
  uint32_t       counter[MI_COUNTERS];
  mi_bank_t      bank[2];
  mi_stage_t     stage[MI_STAGES];
  uint64_t       flow[MI_FW_RECORDS];
  mi_hyst_t      hyst[MI_QUEUES];

  /* ECC log and injected faults */
  uint32_t   ecc_corr[MI_RAMS];
  uint32_t   ecc_uncorr[MI_RAMS];
  uint32_t   ecc_addr[MI_RAMS];
  uint32_t   ecc_info[MI_RAMS];
  uint32_t   ecc_uncorr_rams;
  mi_fault_t fault[MI_FAULTS];
  int        faults;

  /* averages */
  int64_t  qavg[MI_QUEUES];
  int64_t  util_history[MI_UTIL_HISTORY][MI_PORTS];
  uint32_t util_epochs;

  int errors;
} mi_model_t;

extern mi_model_t *mi_model;

/* ========================================================================= */
/* Per-frame records                                                         */
/* ========================================================================= */

typedef struct {
  int discarded;
  int beats;
  int len;
  int bytes;
  int ended;
  int sb_err;
  int runt;
  int giant;
  int bad_keep;
  int aborted;
  int errored;
  int bypass;
} mi_rx_t;

typedef struct {
  int      bank;
  int      truncated;
  int      parse_err;
  int      final_state;
  int      end;
  int      steps;
  int      entry[MI_PARSE_STEPS];
  int      hdr_valid[MI_HDRS];
  int      hdr_off[MI_HDRS];
  int      hdr_class[MI_HDRS];
  int      tel_found;
  int      shim_off;
  int      tel_off;
  int      ip_off;
  int      ip_class;
  uint32_t cont[MI_MD_BASE];
  int      loc_valid[MI_MD_BASE];
  int      loc_off[MI_MD_BASE];
  int      loc_mask[MI_MD_BASE];
} mi_parse_t;

/* Header vector: containers, metadata words 64 to 80, dirty marks */
typedef struct {
  uint32_t cont[MI_MD_BASE];
  uint32_t md[MI_MD_WORDS];
  uint64_t dirty;
} mi_hv_t;

void     mi_rx_classify(const mi_frame_in_t *in, mi_rx_t *rx);
void     mi_parse(const uint8_t *window, int ended, int len, mi_parse_t *p);
uint32_t mi_source_word(const mi_hv_t *hv, uint32_t index);
void     mi_stage_run(int stage, mi_hv_t *hv);
void     mi_stage_run_traced(int stage, mi_hv_t *hv, mi_stage_cover_t *cover);

/* ========================================================================= */
/* Shared helpers                                                            */
/* ========================================================================= */

uint32_t mi_crc32_words(uint32_t poly, const uint32_t *words, int count);
uint32_t mi_crc32_key(uint32_t poly, const uint32_t key[4]);
uint32_t mi_cksum_fold(uint64_t sum);
uint16_t mi_cksum_bytes(const uint8_t *bytes, int len);
int64_t  mi_asr64(int64_t value, unsigned shift);
uint32_t mi_be32(const uint8_t *bytes);
uint16_t mi_be16(const uint8_t *bytes);
void     mi_put_be32(uint8_t *bytes, uint32_t value);
void     mi_put_be16(uint8_t *bytes, uint16_t value);
int      mi_bitmap_words(uint32_t bitmap);

/* How an access uses a flow-record word */
typedef enum {
  MI_FLOW_TABLE_READ,
  MI_FLOW_TABLE_WRITE,
  MI_FLOW_WRITE_BACK
} mi_flow_access_t;

int      mi_ecc_read(int ram, uint32_t loc, uint32_t addr, uint64_t *raw_xor);
uint32_t mi_ecc_em_row(int stage, int bank, uint32_t row);
void     mi_ecc_clear(int ram, uint32_t loc);
int      mi_ecc_flow_word(uint32_t record, mi_flow_access_t access);
void     mi_ecc_clear_counts(void);

void mi_model_regs_reset(void);
void mi_model_count(int counter);
void mi_model_error(const char *what);

#ifdef __cplusplus
}
#endif

#endif
