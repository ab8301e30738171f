/* ------------------------------------------------------------------------- */
/* mi_model_frame.c : per-frame flow, telemetry, flow watch, reports         */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"

#define MASK48 0xFFFFFFFFFFFFull
#define MASK30 0x3FFFFFFFu

/* Report reason bits */
#define REASON_LATENCY 0x01u
#define REASON_DEPTH   0x02u
#define REASON_NEW     0x04u
#define REASON_EVICT   0x08u
#define REASON_REFRESH 0x10u
#define REASON_UP      0x20u
#define REASON_DOWN    0x40u
#define REASON_SINK    0x80u
#define REASON_MASK    0xFFFu

/* Report layout */
#define RPT_HEADER_OFF 42
#define RPT_MD_OFF     58
#define RPT_CLONE_MAX  128
#define RPT_VERSION    2u

typedef struct {
  uint64_t latency;
  uint32_t latency_word;
  uint32_t qavg_word;
  uint32_t util_word;
  uint32_t user_word;
} hop_t;

/* ========================================================================= */
/* Averages                                                                  */
/* ========================================================================= */

void mi_model_util_interval(const uint32_t counts[8])
{
  mi_model_t    *m    = mi_model;
  const int64_t *prev = m->util_history[m->util_epochs % MI_UTIL_HISTORY];
  int64_t       *next = m->util_history[(m->util_epochs + 1u) % MI_UTIL_HISTORY];
  int            p;

  for (p = 0; p < MI_PORTS; p++) {
    int64_t util = prev[p];

    next[p] = util + mi_asr64(((int64_t)counts[p] << 8) - util, m->util_k);
  }
  m->util_epochs++;
}

static uint32_t util_word(uint32_t epoch, int port, int *ok)
{
  const mi_model_t *m = mi_model;
  int64_t           util;

  if (epoch > m->util_epochs || m->util_epochs - epoch >= MI_UTIL_HISTORY) {
    *ok = 0;
    return 0;
  }
  util = m->util_history[epoch % MI_UTIL_HISTORY][port] >> 8;
  return util > 0xFFFFFFFFll ? 0xFFFFFFFFu : (uint32_t)util;
}

/* ========================================================================= */
/* Metadata words                                                            */
/* ========================================================================= */

static int metadata_words(uint32_t bitmap, const mi_frame_in_t *in, const hop_t *hop,
                          uint32_t md[MI_MAX_MD])
{
  const mi_model_t *m     = mi_model;
  uint64_t          ig_ts = in->sb.ig_ts & MASK48;
  uint64_t          eg_ts = in->egress_time & MASK48;
  int               n     = 0;

  if (bitmap & 0x8000u) {
    md[n++] = m->node_id;
  }
  if (bitmap & 0x4000u) {
    md[n++] = ((uint32_t)in->sb.ig_port << 16) | in->sb.eg_port;
  }
  if (bitmap & 0x2000u) {
    md[n++] = hop->latency_word;
  }
  if (bitmap & 0x1000u) {
    md[n++] = ((uint32_t)(in->sb.qid & 0x3Fu) << 24) | (in->sb.deq_depth & 0x1FFFFFu);
  }
  if (bitmap & 0x0800u) {
    md[n++] = (uint32_t)(ig_ts >> 32);
    md[n++] = (uint32_t)ig_ts;
  }
  if (bitmap & 0x0400u) {
    md[n++] = (uint32_t)(eg_ts >> 32);
    md[n++] = (uint32_t)eg_ts;
  }
  if (bitmap & 0x0200u) {
    md[n++] = hop->qavg_word;
  }
  if (bitmap & 0x0100u) {
    md[n++] = hop->util_word;
  }
  if (bitmap & 0x0080u) {
    md[n++] = in->sb.enq_depth & 0x1FFFFFu;
  }
  if (bitmap & 0x0040u) {
    md[n++] = hop->user_word;
  }
  return n;
}

/* ========================================================================= */
/* Flow watch                                                                */
/* ========================================================================= */

static uint32_t saturate8(uint64_t value)
{
  return value > 255u ? 255u : (uint32_t)value;
}

static uint32_t flow_watch(const mi_hv_t *hv, const mi_frame_in_t *in, const hop_t *hop)
{
  mi_model_t *m = mi_model;
  uint32_t    words[MI_FW_HASH_SELS];
  uint32_t    reasons = 0;
  uint32_t    crc;
  uint32_t    index;
  uint32_t    signature;
  uint32_t    lat_bucket;
  uint32_t    depth_bucket;
  uint32_t    now;
  uint64_t    record;
  mi_hyst_t  *h;
  int         count = 0;
  int         i;

  /* record */
  for (i = 0; i < MI_FW_HASH_SELS; i++) {
    if ((m->fw_hash_sel[i] >> 31) & 1u) {
      words[count++] = hv->cont[m->fw_hash_sel[i] & 0x3Fu];
    }
  }
  crc          = mi_crc32_words(MI_EM_POLY0, words, count);
  index        = crc & (MI_FW_RECORDS - 1u);
  signature    = crc >> 16;
  lat_bucket   = saturate8(m->fw_lat_shift >= 32 ? 0u : hop->latency_word >> m->fw_lat_shift);
  depth_bucket = saturate8((in->sb.deq_depth & 0x1FFFFFu) >> m->fw_depth_shift);
  now          = (uint32_t)(in->egress_time >> m->fw_time_shift) & MASK30;
  /* Every tracked frame reads and writes back its whole word, so an error
   * in any of its records is logged and gone after the first frame */
  mi_ecc_flow_word(index, MI_FLOW_WRITE_BACK);
  record = m->flow[index];

  if (((record >> 63) & 1u) == 0) {
    reasons |= REASON_NEW;
  } else if (((record >> 46) & 0xFFFFu) != signature) {
    reasons |= REASON_EVICT;
  } else {
    uint32_t old_lat   = (uint32_t)((record >> 38) & 0xFFu);
    uint32_t old_depth = (uint32_t)((record >> 30) & 0xFFu);
    uint32_t old_time  = (uint32_t)(record & MASK30);
    uint32_t lat_diff  = lat_bucket > old_lat ? lat_bucket - old_lat : old_lat - lat_bucket;
    uint32_t dep_diff  = depth_bucket > old_depth ? depth_bucket - old_depth : old_depth - depth_bucket;

    if (m->fw_lat_delta != 0 && lat_diff >= m->fw_lat_delta) {
      reasons |= REASON_LATENCY;
    }
    if (m->fw_depth_delta != 0 && dep_diff >= m->fw_depth_delta) {
      reasons |= REASON_DEPTH;
    }
    if (((record >> 62) & 1u) ||
        (m->fw_refresh != 0 && ((now - old_time) & MASK30) >= m->fw_refresh)) {
      reasons |= REASON_REFRESH;
    }
  }
  if (reasons != 0) {
    m->flow[index] = ((uint64_t)1 << 63) | ((uint64_t)signature << 46) |
                     ((uint64_t)lat_bucket << 38) | ((uint64_t)depth_bucket << 30) | now;
  }

  /* hysteresis of the queue */
  h = &m->hyst[in->sb.qid & 0x3Fu];
  if (h->enable) {
    uint64_t metric;

    if (h->metric) {
      metric = in->sb.deq_depth & 0x1FFFFFu;
    } else {
      metric = hop->latency > 0x100000000ull ? 0x100000000ull : hop->latency;
    }
    if (!h->state && metric >= h->high) {
      h->state = 1;
      reasons |= REASON_UP;
    } else if (h->state && metric <= h->low) {
      h->state = 0;
      reasons |= REASON_DOWN;
    }
  }
  return reasons;
}

/* A valid record older than half the stamp range is marked refresh due */
static void age_records(uint32_t first, uint32_t count, uint64_t now_ns)
{
  mi_model_t *m   = mi_model;
  uint32_t    now = (uint32_t)(now_ns >> m->fw_time_shift) & MASK30;
  uint32_t    r;

  for (r = first; r < first + count; r++) {
    uint64_t record = m->flow[r];

    if (((record >> 63) & 1u) && ((now - (uint32_t)(record & MASK30)) & MASK30) >= (1u << 29)) {
      m->flow[r] = record | ((uint64_t)1 << 62);
    }
  }
}

void mi_model_fw_age(uint64_t now_ns)
{
  age_records(0, MI_FW_RECORDS, now_ns);
}

void mi_model_rpt_dropped(int collector, int cause, uint32_t count)
{
  mi_model_t *m = mi_model;

  if (count == 0) {
    return;
  }
  if (collector < 0 || collector >= MI_COLLECTORS || cause < 0 || cause > 1 ||
      m->counter[MI_CNT_RPT_SENT] < count || m->collector[collector].seq < count) {
    mi_model_error("report drop outside the reports sent");
    return;
  }
  m->counter[MI_CNT_RPT_SENT] -= count;
  m->counter[cause ? MI_CNT_RPT_DROP_FULL : MI_CNT_RPT_DROP_TOKEN] += count;
  m->collector[collector].seq -= count;
  m->irq_status |= MI_IRQ_RPT_DROP;
}

/* ========================================================================= */
/* Report                                                                    */
/* ========================================================================= */

static void build_report(const uint8_t *data, int clone, int qid, int hdr_len,
                         uint32_t reasons, const uint32_t *md, int words, int collector,
                         mi_frame_out_t *out)
{
  mi_model_t     *m = mi_model;
  mi_collector_t *c = &m->collector[collector];
  uint8_t        *r = out->rpt;
  int             len;
  int             i;

  clone = clone < 0 ? 0 : (clone > MI_RPT_CLONE_MAX ? MI_RPT_CLONE_MAX : clone);
  words = words < 0 ? 0 : (words > MI_MAX_MD ? MI_MAX_MD : words);
  len   = RPT_MD_OFF + 4 * words + clone;

  memset(r, 0, sizeof(out->rpt));

  /* template */
  for (i = 0; i < MI_TEMPLATE_WORDS; i++) {
    uint8_t word[4];

    mi_put_be32(word, c->templ[i]);
    memcpy(&r[4 * i], word, (size_t)(4 * i + 4 <= RPT_HEADER_OFF ? 4 : RPT_HEADER_OFF - 4 * i));
  }
  mi_put_be16(&r[16], (uint16_t)(len - 14));
  mi_put_be16(&r[24], 0);
  mi_put_be16(&r[24], mi_cksum_bytes(&r[14], 20));
  mi_put_be16(&r[38], (uint16_t)(len - 34));
  mi_put_be16(&r[40], 0);

  /* report header */
  mi_put_be32(&r[RPT_HEADER_OFF], (RPT_VERSION << 28) | ((reasons & REASON_MASK) << 16) |
                                      ((uint32_t)words << 12) | (uint32_t)clone);
  mi_put_be32(&r[RPT_HEADER_OFF + 4], c->seq);
  mi_put_be32(&r[RPT_HEADER_OFF + 8], m->node_id);
  mi_put_be32(&r[RPT_HEADER_OFF + 12],
              ((uint32_t)(qid & 0x3F) << 24) | ((uint32_t)hdr_len & 0x3FFFu));

  /* metadata and clone */
  for (i = 0; i < words; i++) {
    mi_put_be32(&r[RPT_MD_OFF + 4 * i], md[i]);
  }
  memcpy(&r[RPT_MD_OFF + 4 * words], data, (size_t)clone);

  c->seq++;
  out->has_report    = 1;
  out->rpt_collector = collector;
  out->rpt_len       = len;
}

/* ========================================================================= */
/* Frame                                                                     */
/* ========================================================================= */

static uint32_t window_word(const uint8_t *window, int offset)
{
  uint32_t word = 0;
  int      i;

  for (i = 0; i < 4; i++) {
    word = (word << 8) | (offset + i < MI_WINDOW ? window[offset + i] : 0u);
  }
  return word;
}

/* Zero for a frame whose length is unknown, and saturated to MD_LENGTH */
static int header_path_length(const mi_rx_t *rx, const mi_parse_t *p, const uint8_t *window)
{
  int length = 0;

  if (rx->ended) {
    length = rx->len;
  } else if (p->ip_off >= 0 && p->ip_class == MI_CLASS_IPV4) {
    length = p->ip_off + (int)(window_word(window, p->ip_off) & 0xFFFFu);
  } else if (p->ip_off >= 0 && p->ip_class == MI_CLASS_IPV6) {
    length = p->ip_off + 40 + (int)(window_word(window, p->ip_off + 4) >> 16);
  }
  return length > MI_MAX_LENGTH ? MI_MAX_LENGTH : length;
}

static void pass_unchanged(const mi_frame_in_t *in, const mi_rx_t *rx, mi_frame_out_t *out)
{
  out->len = rx->bytes;
  memcpy(out->bytes, in->data, (size_t)rx->bytes);
  mi_model_count(MI_CNT_TX_FRAMES);
}

void mi_model_frame(const mi_frame_in_t *in, mi_frame_out_t *out)
{
  mi_model_t *m = mi_model;
  static mi_edit_t edit;
  mi_rx_t     rx;
  mi_parse_t  p;
  mi_hv_t     hv;
  hop_t       hop;
  uint8_t     window[MI_WINDOW];
  uint32_t    md[MI_MAX_MD];
  uint32_t    ctrl;
  uint32_t    shim;
  uint32_t    tel0;
  uint32_t    tel1;
  uint32_t    bitmap;
  uint32_t    reasons = 0;
  int         hdr_len;
  int         len_unknown;
  int         words;
  int         tel_processed = 0;
  int         block_end     = -1;
  int         clone;
  int         util_ok       = 1;
  int         wlen;
  int         s;
  int         i;

  memset(out, 0, sizeof(*out));
  out->cover.parse_end  = MI_PARSE_END_NONE;
  out->cover.insert_off = -1;
  for (s = 0; s < MI_STAGES; s++) {
    out->cover.stage[s].em_bank   = -1;
    out->cover.stage[s].em_way    = -1;
    out->cover.stage[s].tcm_entry = -1;
    out->cover.stage[s].sal_instr = -1;
  }

  /* receive */
  if (in->nbeats < 1 || in->nbeats > MI_MAX_BEATS) {
    mi_model_error("frame beat count out of range");
    out->discarded   = 1;
    out->model_error = 1;
    return;
  }
  mi_rx_classify(in, &rx);
  if (rx.discarded) {
    out->discarded = 1;
    mi_model_count(MI_CNT_RX_RUNT);
    m->irq_status |= MI_IRQ_RX_ERR;
    return;
  }
  mi_model_count(MI_CNT_RX_FRAMES);
  if (rx.sb_err) {
    mi_model_count(MI_CNT_RX_SB_ERR);
  }
  if (rx.runt) {
    mi_model_count(MI_CNT_RX_RUNT);
  }
  if (rx.giant) {
    mi_model_count(MI_CNT_RX_GIANT);
  }
  if (rx.bad_keep) {
    mi_model_count(MI_CNT_RX_BAD_KEEP);
  }
  if (rx.aborted) {
    mi_model_count(MI_CNT_RX_SOF_ABORT);
  }
  if (rx.errored) {
    m->irq_status |= MI_IRQ_RX_ERR;
  }
  out->err                = rx.errored;
  out->bypass             = rx.bypass;
  out->cover.rx_sb_err    = rx.sb_err;
  out->cover.rx_runt      = rx.runt;
  out->cover.rx_giant     = rx.giant;
  out->cover.rx_bad_keep  = rx.bad_keep;
  out->cover.rx_aborted   = rx.aborted;
  if (rx.bypass) {
    out->skipped = 1;
    pass_unchanged(in, &rx, out);
    return;
  }

  /* parse */
  memset(window, 0, sizeof(window));
  wlen = rx.ended ? rx.len : MI_WINDOW;
  memcpy(window, in->data, (size_t)(wlen < MI_WINDOW ? wlen : MI_WINDOW));
  mi_parse(window, rx.ended, rx.len, &p);
  out->truncated         = p.truncated;
  out->parse_err         = p.parse_err;
  out->cover.parse_end   = p.end;
  out->cover.parse_steps = p.steps;
  for (i = 0; i < p.steps && i < MI_COVER_STEPS; i++) {
    const mi_pg_entry_t *entry = &m->bank[p.bank].pg[p.entry[i]];

    out->cover.parse_keyx[i] = entry->keyx;
    out->cover.parse_key[i]  = entry->key;
    out->cover.parse_mask[i] = entry->mask;
    out->cover.parse_next[i] = entry->next;
  }
  if (p.truncated || p.parse_err) {
    mi_model_count(p.truncated ? MI_CNT_TRUNCATED : MI_CNT_PARSE_ERR);
    m->irq_status |= p.truncated ? MI_IRQ_TRUNCATED : MI_IRQ_PARSE_ERR;
    out->skipped = 1;
    pass_unchanged(in, &rx, out);
    return;
  }
  hdr_len      = header_path_length(&rx, &p, window);
  len_unknown  = !rx.ended && p.ip_off < 0;
  out->hdr_len = hdr_len;

  /* header vector */
  memset(&hv, 0, sizeof(hv));
  memcpy(hv.cont, p.cont, sizeof(hv.cont));
  shim = p.tel_found ? window_word(window, p.shim_off) : 0u;
  tel0 = p.tel_found ? window_word(window, p.tel_off) : 0u;
  tel1 = p.tel_found ? window_word(window, p.tel_off + 4) : 0u;
  hv.md[MI_MD_PORTS - MI_MD_BASE]     = ((uint32_t)in->sb.ig_port << 16) | in->sb.eg_port;
  hv.md[MI_MD_QID - MI_MD_BASE]       = in->sb.qid & 0x3Fu;
  hv.md[MI_MD_ENQ_DEPTH - MI_MD_BASE] = in->sb.enq_depth & 0x1FFFFFu;
  hv.md[MI_MD_DEQ_DEPTH - MI_MD_BASE] = in->sb.deq_depth & 0x1FFFFFu;
  hv.md[MI_MD_IG_TS_HI - MI_MD_BASE]  = (uint32_t)((in->sb.ig_ts >> 32) & 0xFFFFu);
  hv.md[MI_MD_IG_TS_LO - MI_MD_BASE]  = (uint32_t)in->sb.ig_ts;
  hv.md[MI_MD_LENGTH - MI_MD_BASE]    = (uint32_t)hdr_len;
  hv.md[MI_MD_STATUS - MI_MD_BASE] =
      (uint32_t)p.truncated << 3 | (uint32_t)p.parse_err << 4 | (uint32_t)p.tel_found << 5 |
      (uint32_t)(!rx.ended && p.ip_off >= 0) << 6 | (uint32_t)len_unknown << 7 |
      ((uint32_t)p.final_state & 0xFFu) << 8 | (uint32_t)p.bank << 16;
  for (i = 0; i < MI_HDRS; i++) {
    if (p.hdr_valid[i]) {
      hv.md[MI_MD_HDR_VALID - MI_MD_BASE] |= 1u << i;
      hv.md[MI_MD_HDR_OFF0 - MI_MD_BASE + i / 4] |= ((uint32_t)p.hdr_off[i] & 0xFFu) << (8 * (i % 4));
    }
  }
  hv.md[MI_MD_SHIM - MI_MD_BASE] = shim;
  hv.md[MI_MD_TEL0 - MI_MD_BASE] = tel0;
  hv.md[MI_MD_TEL1 - MI_MD_BASE] = tel1;
  hv.md[MI_MD_CTRL - MI_MD_BASE] = ((m->sink_ports >> (in->sb.eg_port & 7u)) & 1u) << 12;

  /* stages */
  for (s = 0; s < MI_STAGES; s++) {
    mi_stage_run_traced(s, &hv, &out->cover.stage[s]);
  }
  ctrl = hv.md[MI_MD_CTRL - MI_MD_BASE];

  /* time and averages */
  {
    int64_t *avg = &m->qavg[in->sb.qid & 0x3Fu];

    *avg += mi_asr64(((int64_t)(in->sb.deq_depth & 0x1FFFFFu) << 8) - *avg, m->qavg_k);
    hop.latency      = (in->egress_time - in->sb.ig_ts) & MASK48;
    hop.latency_word = hop.latency > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)hop.latency;
    hop.qavg_word    = (uint32_t)*avg;
    hop.util_word    = util_word(in->util_epoch, in->sb.eg_port & 7, &util_ok);
    hop.user_word    = hv.cont[m->user_cont & 0x3Fu];
    if (!util_ok) {
      mi_model_error("frame utilization epoch outside the kept history");
      out->model_error = 1;
    }
  }

  /* insertion or sink decision */
  memset(&edit, 0, sizeof(edit));
  bitmap = tel1 >> 16;
  words  = mi_bitmap_words(bitmap);
  if (p.tel_found && (shim >> 28) == 1u && (tel0 >> 28) == 1u &&
      (ctrl & MI_CTRL_INS_DISABLE) == 0) {
    uint32_t shim_len = (shim >> 16) & 0xFFu;
    uint32_t mtu      = m->mtu[in->sb.eg_port & 7u];

    tel_processed = 1;
    if (ctrl & MI_CTRL_SINK) {
      block_end = p.shim_off + 4 * (int)shim_len;
      if (shim_len < MI_BLOCK_MIN || len_unknown || block_end > hdr_len ||
          block_end > rx.bytes) {
        mi_model_count(MI_CNT_SINK_ERR);
        out->cover.tel_case = MI_TEL_SINK_ERR;
      } else {
        mi_model_count(MI_CNT_SINK_STRIP);
        out->cover.tel_case = MI_TEL_STRIPPED;
        edit.strip          = 1;
        edit.strip_words    = (int)shim_len;
        out->removed_words  = (int)shim_len;
      }
    } else if (((tel0 >> 8) & 0x1Fu) != (uint32_t)words) {
      mi_model_count(MI_CNT_TEL_MISMATCH);
      out->cover.tel_case = MI_TEL_MISMATCH;
    } else if ((tel0 & 0xFFu) == 0) {
      mi_model_count(MI_CNT_HOP_EXCEEDED);
      out->cover.tel_case = MI_TEL_HOP;
      edit.tel_edit = 1;
      edit.shim_new = shim;
      edit.tel0_new = tel0 | (1u << 25);
    } else if (len_unknown || (uint32_t)hdr_len + 4u * (uint32_t)words > mtu ||
               shim_len + (uint32_t)words > 255u) {
      mi_model_count(MI_CNT_MTU_EXCEEDED);
      out->cover.tel_case = MI_TEL_MTU;
      edit.tel_edit = 1;
      edit.shim_new = shim;
      edit.tel0_new = tel0 | (1u << 24);
    } else {
      mi_model_count(MI_CNT_INSERTED);
      out->cover.tel_case   = MI_TEL_INSERTED;
      out->cover.insert_off = p.tel_off + 8;
      edit.tel_edit = 1;
      edit.shim_new = (shim & ~0x00FF0000u) | ((shim_len + (uint32_t)words) << 16);
      edit.tel0_new = (tel0 & ~0xFFu) | ((tel0 & 0xFFu) - 1u);
      edit.insert   = 1;
      edit.words    = words;
    }
  }
  if (!tel_processed) {
    bitmap = m->report_bitmap;
  }
  words = metadata_words(bitmap, in, &hop, md);
  if (edit.insert) {
    memcpy(edit.md, md, sizeof(md));
    out->inserted_words = edit.words;
  }

  /* One report carries every reason. A stripped sink frame exports its
   * block, cloned up to the block end. */
  if ((m->ctrl & MI_CTRL_FW) && (ctrl & MI_CTRL_FW_ENABLE)) {
    reasons = flow_watch(&hv, in, &hop);
  }
  clone = rx.len < RPT_CLONE_MAX ? rx.len : RPT_CLONE_MAX;
  if (edit.strip) {
    reasons |= REASON_SINK;
    clone = block_end;
  }
  out->rpt_reasons = reasons;
  out->rpt_raised  = reasons != 0;
  if (reasons != 0) {
    if (m->ctrl & MI_CTRL_RPT) {
      mi_model_count(MI_CNT_RPT_SENT);
      build_report(in->data, clone, in->sb.qid, hdr_len, reasons, md, words,
                   (int)((ctrl >> 8) & 3u), out);
    } else {
      mi_model_count(MI_CNT_RPT_DROP_OFF);
      m->irq_status |= MI_IRQ_RPT_DROP;
    }
  }

  /* edits */
  edit.shim_off = p.tel_found ? p.shim_off : -1;
  for (i = 0; i < MI_HDRS; i++) {
    edit.hdr[i].valid  = p.hdr_valid[i];
    edit.hdr[i].hclass = p.hdr_class[i];
    edit.hdr[i].offset = p.hdr_off[i];
  }
  for (i = 0; i < MI_CONTS; i++) {
    edit.cont[i].valid     = p.loc_valid[i];
    edit.cont[i].offset    = p.loc_off[i];
    edit.cont[i].byte_mask = p.loc_mask[i];
    edit.cont[i].value     = hv.cont[i];
    edit.cont[i].dirty     = (int)((hv.dirty >> i) & 1u);
  }
  out->len = mi_model_edit(in->data, rx.bytes, &edit, out->bytes);
  mi_model_count(MI_CNT_TX_FRAMES);
}

void mi_model_rx_discard(int beats)
{
  if (beats > 0) {
    mi_model->counter[MI_CNT_RX_DISCARD] += (uint32_t)beats;
  }
}

/* ========================================================================= */
/* Report of one request at the report unit                                  */
/* ========================================================================= */
#include "mi_model_rpt.h"

void mi_model_rpt_frame(const mi_rpt_req_t *req, mi_frame_out_t *out)
{
  build_report(req->clone, req->clone_bytes, (int)req->qid, (int)req->hdr_len, req->reasons,
               req->md, req->md_words, req->collector & (MI_COLLECTORS - 1), out);
}

/* ========================================================================= */
/* Flow watch slot by slot                                                   */
/* ========================================================================= */

/* A frame as the flow watch unit sees it, with the containers as they leave
 * the last stage and the control word's enable. Returns the reasons. */
uint32_t mi_model_fw_frame(const uint32_t cont[MI_MD_BASE], uint32_t qid, uint32_t deq_depth,
                           uint64_t ig_ts, uint64_t egress_time, int enabled)
{
  static mi_frame_in_t in;
  mi_hv_t              hv;
  hop_t                hop;
  int                  i;

  if (!(mi_model->ctrl & MI_CTRL_FW) || !enabled) {
    return 0;
  }
  memset(&hv, 0, sizeof(hv));
  for (i = 0; i < MI_CONTS; i++) {
    hv.cont[i] = cont[i];
  }
  memset(&in.sb, 0, sizeof(in.sb));
  in.sb.qid        = (uint8_t)(qid & 0x3Fu);
  in.sb.deq_depth  = deq_depth & 0x1FFFFFu;
  in.sb.ig_ts      = ig_ts & MASK48;
  in.egress_time   = egress_time;
  memset(&hop, 0, sizeof(hop));
  hop.latency      = (in.egress_time - in.sb.ig_ts) & MASK48;
  hop.latency_word = hop.latency > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)hop.latency;
  return flow_watch(&hv, &in, &hop);
}

/* Scrub slot of the flow-record word that holds the record, with ageing */
void mi_model_fw_scrub(uint32_t record, uint64_t now_ns)
{
  uint32_t first = record & (MI_FW_RECORDS - 1u) & ~(MI_FW_PER_WORD - 1u);

  mi_ecc_flow_word(first, MI_FLOW_WRITE_BACK);
  age_records(first, MI_FW_PER_WORD, now_ns);
}
