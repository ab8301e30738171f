/* ------------------------------------------------------------------------- */
/* mi_model.h : Marshal-INT transaction-level reference model API            */
/* ------------------------------------------------------------------------- */
#ifndef MI_MODEL_H
#define MI_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================= */
/* Frame interface                                                           */
/* ========================================================================= */

/* Room for frames past the 16,383-byte limit of the received length, so
 * that the saturation can be modeled */
#define MI_MAX_BEATS 144

/* A sink export clones up to the end of a telemetry block that starts in
 * the window, so the longest report takes eleven beats */
#define MI_RPT_CLONE_MAX 1264
#define MI_RPT_MAX_BEATS 11

typedef struct {
  uint16_t ig_port;
  uint16_t eg_port;
  uint8_t  qid;
  uint32_t enq_depth;
  uint32_t deq_depth;
  uint64_t ig_ts;
  int      sb_err;
} mi_sideband_t;

typedef struct {
  int           nbeats;
  uint8_t       data[MI_MAX_BEATS * 128];
  uint8_t       keep[MI_MAX_BEATS * 16];
  int           aborted;
  mi_sideband_t sb;
  uint64_t      egress_time;
  uint32_t      util_epoch;
} mi_frame_in_t;

/* What the model decided for one frame, kept for the cover points */
#define MI_COVER_STEPS  12
#define MI_COVER_STAGES 6

/* How parsing ended */
enum {
  MI_PARSE_END_NONE     = -1,
  MI_PARSE_END_ACCEPT   = 0,
  MI_PARSE_END_NO_MATCH = 1,
  MI_PARSE_END_TRUNC    = 2,
  MI_PARSE_END_ERROR    = 3,
  MI_PARSE_END_STEPS    = 4
};

/* Telemetry case of section 6.4 */
enum {
  MI_TEL_NONE     = 0,
  MI_TEL_MISMATCH = 1,
  MI_TEL_HOP      = 2,
  MI_TEL_MTU      = 3,
  MI_TEL_INSERTED = 4,
  MI_TEL_SINK_ERR = 5,
  MI_TEL_STRIPPED = 6
};

typedef struct {
  int      enabled;
  int      em_bank;
  int      em_way;
  int      tcm_entry;
  int      tcm_matches;
  uint32_t op_codes;
  uint32_t op_preds_on;
  uint32_t op_preds_off;
  int      sal_instr;
  int      sal_cmp;
  int      sal_pred;
  int      sal_lo_op;
  int      sal_hi_op;
  int      sal_out;
  uint32_t sal_index;
} mi_stage_cover_t;

typedef struct {
  int              rx_sb_err;
  int              rx_runt;
  int              rx_giant;
  int              rx_bad_keep;
  int              rx_aborted;
  int              tel_case;
  int              insert_off;
  int              parse_end;
  int              parse_steps;
  uint32_t         parse_keyx[MI_COVER_STEPS];
  uint32_t         parse_key[MI_COVER_STEPS];
  uint32_t         parse_mask[MI_COVER_STEPS];
  uint32_t         parse_next[MI_COVER_STEPS];
  mi_stage_cover_t stage[MI_COVER_STAGES];
} mi_cover_t;

typedef struct {
  int     discarded;
  int     len;
  uint8_t bytes[MI_MAX_BEATS * 128 + 64];
  int     err;
  int     has_report;
  int     rpt_collector;
  int     rpt_len;
  uint8_t rpt[MI_RPT_MAX_BEATS * 128];

  /* diagnostics */
  int      bypass;
  int      parse_err;
  int      truncated;
  int      skipped;
  int      inserted_words;
  int      removed_words;
  int      hdr_len;
  int      rpt_raised;
  uint32_t rpt_reasons;
  int      model_error;
  mi_cover_t cover;
} mi_frame_out_t;

void mi_model_reset(void);
int  mi_model_reg_write(uint32_t addr, uint32_t data, uint32_t strb);
int  mi_model_reg_read(uint32_t addr, uint32_t *data);
void mi_model_util_interval(const uint32_t counts[8]);
void mi_model_frame(const mi_frame_in_t *in, mi_frame_out_t *out);

/* Beats discarded outside a frame (RX_DISCARD) */
void mi_model_rx_discard(int beats);

/* Ageing of every flow record at time now_ns, as one scrub walk applies it,
 * without the ECC write-back of its slots */
void mi_model_fw_age(uint64_t now_ns);

/* Table RAM errors: ram as numbered by the ECC log, loc the entry (exact
 * match: row << 7 | way, flow records: the record), flips 1 or 2, the
 * syndrome the log shows and the data bits the flips changed */
void mi_model_ecc_inject(int ram, uint32_t loc, int flips, uint32_t syndrome, uint64_t raw_xor);
int  mi_model_ecc_faults(void);
void mi_model_ecc_scrub(int ram, uint32_t loc, uint32_t addr);
int  mi_model_em_locate(int stage, const uint32_t key[4]);
int  mi_model_fw_valid(int nth);

/* Copies of the whole model state, so a caller can try several orders of
 * events and keep one. Slots 0 and 1. */
void mi_model_save(int slot);
void mi_model_restore(int slot);

/* Table commands and bank switches held pending: with hold on, each one
 * takes effect at once but stays busy until the caller completes it, and
 * the writes that the block refuses while one is pending are refused */
#define MI_PENDING_TABLE  0
#define MI_PENDING_SWITCH 1
void mi_model_hold_commands(int on);
void mi_model_command_done(int kind);
/* Reports of a collector that the block dropped for lack of a token (cause
 * 0) or a full FIFO (cause 1), which the model counted as sent */
void mi_model_rpt_dropped(int collector, int cause, uint32_t count);

/* o_irq as the registers give it */
int mi_model_irq(void);

/* Internal consistency failures seen since reset */
int mi_model_errors(void);

/* ========================================================================= */
/* Deparser edit on its own                                                  */
/* ========================================================================= */

typedef struct {
  int valid;
  int hclass;
  int offset;
} mi_hdr_t;

typedef struct {
  int      valid;
  int      offset;
  int      byte_mask;
  uint32_t value;
  int      dirty;
} mi_cont_t;

/* shim_off is the offset of the telemetry block's shim, or -1 without a
 * block. A strip removes the block of strip_words words at shim_off and
 * restores the carrier field from the shim's next field as received; it
 * excludes the telemetry field edit and the insertion. */
typedef struct {
  mi_hdr_t  hdr[16];
  mi_cont_t cont[64];
  int       shim_off;
  int       tel_edit;
  uint32_t  shim_new;
  uint32_t  tel0_new;
  int       insert;
  int       words;
  uint32_t  md[12];
  int       skip;
  int       strip;
  int       strip_words;
} mi_edit_t;

int mi_model_edit(const uint8_t *in, int len, const mi_edit_t *e, uint8_t *out);

/* ========================================================================= */
/* Flow watch slot by slot                                                   */
/* ========================================================================= */

/* One tracked frame of the flow watch unit, returning its reasons, and one
 * scrub slot of a flow-record word with its ageing */
uint32_t mi_model_fw_frame(const uint32_t cont[64], uint32_t qid, uint32_t deq_depth,
                           uint64_t ig_ts, uint64_t egress_time, int enabled);
void     mi_model_fw_scrub(uint32_t record, uint64_t now_ns);

#ifdef __cplusplus
}
#endif

#endif
