/* ------------------------------------------------------------------------- */
/* mi_model_dpi.c : DPI-C wrappers of the reference model                    */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_driver.h"
#include "mi_model.h"
#include "mi_model_int.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static mi_frame_in_t  frame_in;
static mi_frame_out_t frame_out;
static mi_edit_t      edit;
static uint8_t        edit_in[MI_MAX_BEATS * 128];
static uint8_t        edit_out[MI_MAX_BEATS * 128 + 64];
static int            edit_len;


/* ========================================================================= */
/* Model state                                                               */
/* ========================================================================= */

void mi_dpi_reset(void)
{
  mi_model_reset();
}

int mi_dpi_reg_write(unsigned int addr, unsigned int data, unsigned int strb)
{
  return mi_model_reg_write(addr, data, strb);
}

int mi_dpi_reg_read(unsigned int addr, unsigned int *data)
{
  uint32_t value = 0;
  int      resp  = mi_model_reg_read(addr, &value);

  *data = value;
  return resp;
}

void mi_dpi_save(int slot)
{
  mi_model_save(slot);
}

void mi_dpi_restore(int slot)
{
  mi_model_restore(slot);
}

void mi_dpi_hold_commands(int on)
{
  mi_model_hold_commands(on);
}

void mi_dpi_command_done(int kind)
{
  mi_model_command_done(kind);
}

void mi_dpi_util_interval(unsigned int count0, unsigned int count1, unsigned int count2,
                          unsigned int count3, unsigned int count4, unsigned int count5,
                          unsigned int count6, unsigned int count7)
{
  uint32_t counts[8];

  counts[0] = count0;
  counts[1] = count1;
  counts[2] = count2;
  counts[3] = count3;
  counts[4] = count4;
  counts[5] = count5;
  counts[6] = count6;
  counts[7] = count7;
  mi_model_util_interval(counts);
}

/* ========================================================================= */
/* Frames                                                                    */
/* ========================================================================= */

void mi_dpi_frame_begin(unsigned int ig_port, unsigned int eg_port, unsigned int qid,
                        unsigned int enq_depth, unsigned int deq_depth,
                        unsigned long long ig_ts, int sb_err)
{
  memset(&frame_in, 0, sizeof(frame_in));
  frame_in.sb.ig_port   = (uint16_t)ig_port;
  frame_in.sb.eg_port   = (uint16_t)eg_port;
  frame_in.sb.qid       = (uint8_t)(qid & 0x3Fu);
  frame_in.sb.enq_depth = enq_depth & 0x1FFFFFu;
  frame_in.sb.deq_depth = deq_depth & 0x1FFFFFu;
  frame_in.sb.ig_ts     = ig_ts & 0xFFFFFFFFFFFFull;
  frame_in.sb.sb_err    = sb_err != 0;
}

void mi_dpi_frame_beat(const unsigned int *data, const unsigned int *keep)
{
  int beat = frame_in.nbeats;
  int i;

  if (beat >= MI_MAX_BEATS) {
    frame_in.nbeats = MI_MAX_BEATS + 1;
    return;
  }
  for (i = 0; i < 128; i++) {
    frame_in.data[128 * beat + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  }
  for (i = 0; i < 16; i++) {
    frame_in.keep[16 * beat + i] = (uint8_t)(keep[i / 4] >> (8 * (i % 4)));
  }
  frame_in.nbeats++;
}

int mi_dpi_frame_end(int aborted, unsigned long long egress_time, unsigned int util_epoch)
{
  frame_in.aborted     = aborted != 0;
  frame_in.egress_time = egress_time;
  frame_in.util_epoch  = util_epoch;
  mi_model_frame(&frame_in, &frame_out);
  return (frame_out.discarded ? 1 : 0) | (frame_out.err ? 2 : 0) | (frame_out.has_report ? 4 : 0);
}

int mi_dpi_out_len(void)
{
  return frame_out.len;
}

int mi_dpi_out_byte(int index)
{
  return index >= 0 && index < frame_out.len ? frame_out.bytes[index] : 0;
}

int mi_dpi_rpt_len(void)
{
  return frame_out.has_report ? frame_out.rpt_len : 0;
}

int mi_dpi_rpt_collector(void)
{
  return frame_out.rpt_collector;
}

int mi_dpi_rpt_byte(int index)
{
  return index >= 0 && index < frame_out.rpt_len ? frame_out.rpt[index] : 0;
}

int mi_dpi_out_bypass(void)
{
  return frame_out.bypass;
}

int mi_dpi_out_parse_err(void)
{
  return frame_out.parse_err;
}

int mi_dpi_out_truncated(void)
{
  return frame_out.truncated;
}

int mi_dpi_out_skipped(void)
{
  return frame_out.skipped;
}

int mi_dpi_out_words(void)
{
  return frame_out.inserted_words;
}

int mi_dpi_out_hdr_len(void)
{
  return frame_out.hdr_len;
}

int mi_dpi_out_rpt_raised(void)
{
  return frame_out.rpt_raised;
}

unsigned int mi_dpi_out_rpt_reasons(void)
{
  return frame_out.rpt_reasons;
}

int mi_dpi_out_removed(void)
{
  return frame_out.removed_words;
}

/* ========================================================================= */
/* Coverage record of the last frame_end                                     */
/* ========================================================================= */

int mi_dpi_cov_rx(void)
{
  const mi_cover_t *c = &frame_out.cover;

  return (c->rx_sb_err ? 1 : 0) | (c->rx_runt ? 2 : 0) | (c->rx_giant ? 4 : 0) |
         (c->rx_bad_keep ? 8 : 0) | (c->rx_aborted ? 16 : 0);
}

int mi_dpi_cov_tel_case(void)
{
  return frame_out.cover.tel_case;
}

int mi_dpi_cov_insert_off(void)
{
  return frame_out.cover.insert_off;
}

int mi_dpi_cov_parse_end(void)
{
  return frame_out.cover.parse_end;
}

int mi_dpi_cov_parse_steps(void)
{
  return frame_out.cover.parse_steps;
}

int mi_dpi_cov_parse_edges(void)
{
  return mi_drv_default_edges();
}

int mi_dpi_cov_parse_edge(int step)
{
  const mi_cover_t *c = &frame_out.cover;

  if (step < 0 || step >= c->parse_steps || step >= MI_COVER_STEPS) {
    return -1;
  }
  return mi_drv_default_edge(c->parse_keyx[step], c->parse_key[step], c->parse_mask[step],
                             c->parse_next[step]);
}

int mi_dpi_cov_parse_class(int step)
{
  const mi_cover_t *c = &frame_out.cover;

  if (step < 0 || step >= c->parse_steps || step >= MI_COVER_STEPS) {
    return -1;
  }
  return (int)((c->parse_next[step] >> 28) & 7u);
}

int mi_dpi_cov_stage(int stage, int field)
{
  const mi_stage_cover_t *c;

  if (stage < 0 || stage >= MI_COVER_STAGES) {
    return -1;
  }
  c = &frame_out.cover.stage[stage];
  switch (field) {
    case 0:  return c->enabled;
    case 1:  return c->em_bank;
    case 2:  return c->em_way;
    case 3:  return c->tcm_entry;
    case 4:  return c->tcm_matches;
    case 5:  return (int)c->op_codes;
    case 6:  return (int)c->op_preds_on;
    case 7:  return (int)c->op_preds_off;
    case 8:  return c->sal_instr;
    case 9:  return c->sal_cmp;
    case 10: return c->sal_pred;
    case 11: return c->sal_lo_op;
    case 12: return c->sal_hi_op;
    case 13: return c->sal_out;
    case 14: return (int)c->sal_index;
    default: return -1;
  }
}

void mi_dpi_rx_discard(int beats)
{
  mi_model_rx_discard(beats);
}

void mi_dpi_fw_age(unsigned long long now_ns)
{
  mi_model_fw_age(now_ns);
}

void mi_dpi_rpt_dropped(int collector, int cause, unsigned int count)
{
  mi_model_rpt_dropped(collector, cause, count);
}

/* Number of the first argument that differs from the model's size, or 0 */
int mi_dpi_size_mismatch(int stages, int containers, int operations, int em_rows,
                         int tcm_entries, int programs, int sal_words, int flow_records,
                         int pg_entries, int parse_steps, int instances, int rpt_fifo_beats,
                         int dl_beats, int hrf_depth, int side_depth)
{
  const int given[]  = {stages,      containers,  operations,   em_rows,     tcm_entries,
                        programs,    sal_words,   flow_records, pg_entries,  parse_steps,
                        instances,   rpt_fifo_beats, dl_beats,  hrf_depth,
                        side_depth};
  const int model[]  = {MI_STAGES,   MI_CONTS,    MI_OPS,       MI_EM_ROWS,  MI_TCM_ENTRIES,
                        MI_PROGS,    MI_SAL_REGS, MI_FW_RECORDS, MI_PG_ENTRIES, MI_PARSE_STEPS,
                        MI_HDRS,     MI_RPT_FIFO, MI_DL_BEATS,  MI_HRF_DEPTH,
                        MI_SIDE_DEPTH};
  int       i;

  for (i = 0; i < (int)(sizeof(model) / sizeof(model[0])); i++) {
    if (given[i] != model[i]) {
      return i + 1;
    }
  }
  return 0;
}

int mi_dpi_irq(void)
{
  return mi_model_irq();
}

int mi_dpi_model_errors(void)
{
  return mi_model_errors();
}

/* ========================================================================= */
/* Deparser edit                                                             */
/* ========================================================================= */

void mi_dpi_edit_clear(void)
{
  memset(&edit, 0, sizeof(edit));
  memset(edit_in, 0, sizeof(edit_in));
  edit.shim_off = -1;
  edit_len      = 0;
}

void mi_dpi_edit_block(int shim_off)
{
  edit.shim_off = shim_off < 0 ? -1 : shim_off;
}

void mi_dpi_edit_hdr(int index, int valid, int hclass, int offset)
{
  if (index >= 0 && index < 16) {
    edit.hdr[index].valid  = valid;
    edit.hdr[index].hclass = hclass;
    edit.hdr[index].offset = offset;
  }
}

void mi_dpi_edit_cont(int index, int valid, int offset, int byte_mask, unsigned int value,
                      int dirty)
{
  if (index >= 0 && index < 64) {
    edit.cont[index].valid     = valid;
    edit.cont[index].offset    = offset;
    edit.cont[index].byte_mask = byte_mask;
    edit.cont[index].value     = value;
    edit.cont[index].dirty     = dirty;
  }
}

void mi_dpi_edit_tel(int tel_edit, unsigned int shim_new, unsigned int tel0_new, int insert,
                     int words, int skip)
{
  edit.tel_edit = tel_edit;
  edit.shim_new = shim_new;
  edit.tel0_new = tel0_new;
  edit.insert   = insert;
  edit.words    = words;
  edit.skip     = skip;
}

void mi_dpi_edit_strip(int strip, int words)
{
  edit.strip       = strip;
  edit.strip_words = words;
}

void mi_dpi_edit_md(int index, unsigned int value)
{
  if (index >= 0 && index < 12) {
    edit.md[index] = value;
  }
}

void mi_dpi_edit_in_byte(int index, int value)
{
  if (index >= 0 && index < (int)sizeof(edit_in)) {
    edit_in[index] = (uint8_t)value;
  }
}

int mi_dpi_edit_run(int len)
{
  if (len < 0 || len > (int)sizeof(edit_in)) {
    return -1;
  }
  edit_len = mi_model_edit(edit_in, len, &edit, edit_out);
  return edit_len;
}

int mi_dpi_edit_out_byte(int index)
{
  return index >= 0 && index < edit_len ? edit_out[index] : 0;
}

/* ========================================================================= */
/* Telemetry source of the driver                                            */
/* ========================================================================= */

static uint8_t source_in[MI_MAX_BEATS * 128];
static uint8_t source_out[MI_MAX_BEATS * 128 + 12];
static int     source_len;

void mi_dpi_source_in_byte(int index, int value)
{
  if (index >= 0 && index < (int)sizeof(source_in)) {
    source_in[index] = (uint8_t)value;
  }
}

int mi_dpi_source_run(int len, int shim_port, int shim_dscp, int bitmap, int rhc, int domain)
{
  mi_drv_source_t source;

  if (len < 0 || len > (int)sizeof(source_in)) {
    return -1;
  }
  source.shim_port = (uint16_t)shim_port;
  source.shim_dscp = (uint8_t)shim_dscp;
  source.bitmap    = (uint16_t)bitmap;
  source.rhc       = (uint8_t)rhc;
  source.domain    = (uint16_t)domain;
  source_len       = mi_drv_source_frame(&source, source_in, len, source_out);
  return source_len;
}

int mi_dpi_source_out_byte(int index)
{
  return index >= 0 && index < source_len ? source_out[index] : 0;
}

/* ========================================================================= */
/* Table RAM errors                                                          */
/* ========================================================================= */

void mi_dpi_ecc_inject(int ram, unsigned int loc, int flips, unsigned int syndrome,
                       unsigned int raw_lo, unsigned int raw_hi)
{
  mi_model_ecc_inject(ram, loc, flips, syndrome, ((uint64_t)raw_hi << 32) | raw_lo);
}

int mi_dpi_ecc_faults(void)
{
  return mi_model_ecc_faults();
}

int mi_dpi_em_locate(int stage, unsigned int key0, unsigned int key1, unsigned int key2,
                     unsigned int key3)
{
  uint32_t key[4];

  key[0] = key0;
  key[1] = key1;
  key[2] = key2;
  key[3] = key3;
  return mi_model_em_locate(stage, key);
}

int mi_dpi_fw_valid(int nth)
{
  return mi_model_fw_valid(nth);
}

void mi_dpi_ecc_scrub(int ram, unsigned int loc, unsigned int addr)
{
  mi_model_ecc_scrub(ram, loc, addr);
}

/* ========================================================================= */
/* Flow watch slot by slot                                                   */
/* ========================================================================= */

unsigned int mi_dpi_fw_frame(const unsigned int *cont, unsigned int qid, unsigned int deq_depth,
                             unsigned long long ig_ts, unsigned long long egress_time,
                             int enabled)
{
  uint32_t words[64];
  int      i;

  for (i = 0; i < 64; i++) {
    words[i] = cont[i];
  }
  return mi_model_fw_frame(words, qid, deq_depth, ig_ts, egress_time, enabled);
}

void mi_dpi_fw_scrub(unsigned int record, unsigned long long now_ns)
{
  mi_model_fw_scrub(record, now_ns);
}

#ifdef __cplusplus
}
#endif
