/* ------------------------------------------------------------------------- */
/* mi_model_parse.c : receive checks, parse graph and container map          */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"

/* ========================================================================= */
/* Receive                                                                   */
/* ========================================================================= */

static int keep_count(const mi_frame_in_t *in, int beat)
{
  int count = 0;
  int i;

  for (i = 0; i < 128; i++) {
    count += (in->keep[16 * beat + i / 8] >> (i % 8)) & 1;
  }
  return count;
}

static int keep_full(const mi_frame_in_t *in, int beat)
{
  return keep_count(in, beat) == 128;
}

/* A nonzero run of high bits from bit 0 */
static int keep_contiguous(const mi_frame_in_t *in, int beat)
{
  int count = keep_count(in, beat);
  int i;

  if (count == 0) {
    return 0;
  }
  for (i = 0; i < count; i++) {
    if (((in->keep[16 * beat + i / 8] >> (i % 8)) & 1) == 0) {
      return 0;
    }
  }
  return 1;
}

void mi_rx_classify(const mi_frame_in_t *in, mi_rx_t *rx)
{
  const mi_model_t *m     = mi_model;
  int               beats = in->nbeats;
  int               early_bad_keep;
  int               k;

  memset(rx, 0, sizeof(*rx));
  rx->aborted = in->aborted != 0;
  rx->sb_err  = in->sb.sb_err != 0;

  if (beats == 1 && keep_count(in, 0) == 0 && !rx->aborted) {
    rx->discarded = 1;
    return;
  }

  /* Keep checks as each beat is accepted: a beat with tlast low must be
   * full, and an aborted frame has no beat with tlast high. */
  rx->beats = beats;
  for (k = 0; k < beats; k++) {
    int with_last = k == beats - 1 && !rx->aborted;

    if (!with_last) {
      if (!keep_full(in, k)) {
        rx->bad_keep = 1;
      }
    } else if (keep_count(in, k) == 0) {
      rx->beats    = beats - 1;
      rx->bad_keep = 1;
    } else if (!keep_contiguous(in, k)) {
      rx->bad_keep = 1;
    }
  }
  /* Every beat of an aborted frame arrived before the last, so counts whole */
  if (rx->aborted) {
    rx->len = 128 * rx->beats;
  } else {
    rx->len = 128 * (rx->beats - 1) + keep_count(in, rx->beats - 1);
  }
  /* Only the length saturates: every byte of a longer frame leaves */
  rx->bytes = rx->len;
  if (rx->len > MI_MAX_LENGTH) {
    rx->len = MI_MAX_LENGTH;
  }
  if (rx->len == 0) {
    rx->discarded = 1;
    return;
  }

  /* A saturated length is past any GIANT_LIMIT, 16,383 included */
  rx->runt    = rx->len < (int)m->runt_limit;
  rx->giant   = rx->len > (int)m->giant_limit || rx->bytes > MI_MAX_LENGTH;
  rx->errored = rx->sb_err || rx->runt || rx->giant || rx->bad_keep || rx->aborted;

  /* The slot leaves at the second beat, so only a frame complete by then
   * has all its errors known early. */
  rx->ended = (!rx->aborted && beats <= 2) || (rx->aborted && beats == 1);
  if (rx->ended) {
    rx->bypass = rx->errored;
  } else {
    early_bad_keep = !keep_full(in, 0) || !keep_full(in, 1);
    rx->bypass     = rx->sb_err || early_bad_keep;
  }
}

/* ========================================================================= */
/* Parser                                                                    */
/* ========================================================================= */

typedef struct {
  const uint8_t *window;
  int            ended;
  int            len;
} window_t;

static uint32_t window_byte(const window_t *w, int offset)
{
  if (offset < 0 || offset >= MI_WINDOW || (w->ended && offset >= w->len)) {
    return 0;
  }
  return w->window[offset];
}

static uint32_t window_word(const window_t *w, int offset)
{
  return (window_byte(w, offset) << 24) | (window_byte(w, offset + 1) << 16) |
         (window_byte(w, offset + 2) << 8) | window_byte(w, offset + 3);
}

static int graph_lookup(const mi_bank_t *bank, uint32_t state, uint32_t port_flag,
                        uint32_t dscp_flag, uint32_t lookahead)
{
  uint32_t keyx = state | (port_flag << 8) | (dscp_flag << 9);
  int      e;

  for (e = 0; e < MI_PG_ENTRIES; e++) {
    const mi_pg_entry_t *entry = &bank->pg[e];

    if (((entry->keyx >> 31) & 1u) == 0) {
      continue;
    }
    if (((keyx ^ entry->keyx) & entry->maskx & 0x3FFu) != 0) {
      continue;
    }
    if (((lookahead ^ entry->key) & entry->mask) != 0) {
      continue;
    }
    return e;
  }
  return -1;
}

void mi_parse(const uint8_t *window, int ended, int len, mi_parse_t *p)
{
  const mi_model_t *m    = mi_model;
  const mi_bank_t  *bank = &m->bank[m->active_bank];
  window_t          w;
  uint32_t          state;
  int               key_off;
  int               len_off;
  int               hdr_off  = 0;
  int               ip_last  = -1;
  int               ip_class = 0;
  int               step_class[MI_PARSE_STEPS];
  int               step_off[MI_PARSE_STEPS];
  int               step_len[MI_PARSE_STEPS];
  int               steps = 0;
  int               c;
  int               i;

  memset(p, 0, sizeof(*p));
  p->bank     = (int)m->active_bank;
  p->shim_off = -1;
  p->tel_off  = -1;
  p->ip_off   = -1;
  p->end      = MI_PARSE_END_ACCEPT;
  w.window    = window;
  w.ended     = ended;
  w.len       = len;

  state   = bank->init & 0xFFu;
  key_off = (int)((bank->init >> 8) & 0xFFu);
  len_off = (int)((bank->init >> 16) & 0xFFu);

  for (;;) {
    uint32_t lookahead;
    uint32_t port_flag;
    uint32_t dscp_flag = 0;
    uint32_t len_byte;
    uint32_t next;
    uint32_t rule;
    int      entry;
    int      hdr_len;
    int      instance;

    if (state == 0) {
      break;
    }
    if (steps == MI_PARSE_STEPS) {
      p->parse_err = 1;
      p->end       = MI_PARSE_END_STEPS;
      break;
    }
    if (ended && hdr_off >= len) {
      p->truncated = 1;
      p->end       = MI_PARSE_END_TRUNC;
      break;
    }
    if (hdr_off >= MI_WINDOW) {
      p->parse_err = 1;
      p->end       = MI_PARSE_END_ERROR;
      break;
    }

    /* key */
    lookahead = window_word(&w, hdr_off + key_off);
    port_flag = (lookahead & 0xFFFFu) == (bank->shim_port & 0xFFFFu);
    if (ip_last >= 0) {
      uint32_t dscp;
      uint32_t value = bank->shim_dscp & 0x3Fu;
      uint32_t mask  = (bank->shim_dscp >> 8) & 0x3Fu;

      if (ip_class == MI_CLASS_IPV4) {
        dscp = window_byte(&w, ip_last + 1) >> 2;
      } else {
        dscp = (window_word(&w, ip_last) >> 22) & 0x3Fu;
      }
      dscp_flag = ((dscp ^ value) & mask) == 0;
    }
    entry = graph_lookup(bank, state, port_flag, dscp_flag, lookahead);
    if (entry < 0) {
      p->end = MI_PARSE_END_NO_MATCH;
      break;
    }

    /* header length */
    len_byte = window_byte(&w, hdr_off + len_off);
    rule     = bank->pg[entry].len;
    hdr_len  = (int)((rule & 0xFFu) +
                    ((((len_byte & ((rule >> 8) & 0xFFu)) >> ((rule >> 16) & 7u)))
                     << ((rule >> 20) & 7u)));
    if (ended && hdr_off + hdr_len > len) {
      p->truncated = 1;
      p->end       = MI_PARSE_END_TRUNC;
      break;
    }
    if (hdr_off + hdr_len > MI_WINDOW || (hdr_len & 1)) {
      p->parse_err = 1;
      p->end       = MI_PARSE_END_ERROR;
      break;
    }

    /* record */
    next                   = bank->pg[entry].next;
    instance               = (int)((next >> 24) & (MI_HDRS - 1u));
    p->hdr_valid[instance] = 1;
    p->hdr_off[instance]   = hdr_off;
    p->hdr_class[instance] = (int)((next >> 28) & 7u);
    step_class[steps]      = p->hdr_class[instance];
    step_off[steps]        = hdr_off;
    step_len[steps]        = hdr_len;
    p->entry[steps]        = entry;
    steps++;
    if (p->hdr_class[instance] == MI_CLASS_IPV4 || p->hdr_class[instance] == MI_CLASS_IPV6) {
      ip_last  = hdr_off;
      ip_class = p->hdr_class[instance];
      if (p->ip_off < 0) {
        p->ip_off   = hdr_off;
        p->ip_class = ip_class;
      }
    }

    state   = next & 0xFFu;
    key_off = (int)((next >> 8) & 0xFFu);
    len_off = (int)((next >> 16) & 0xFFu);
    hdr_off += hdr_len;
  }
  p->final_state = (int)state;
  p->steps       = steps;

  /* telemetry block: the first shim whose next recorded header is a
   * telemetry header of at least 8 bytes, 4 bytes behind it, whatever the
   * instances hold later */
  for (i = 0; i + 1 < steps; i++) {
    if (step_class[i] == MI_CLASS_SHIM && step_class[i + 1] == MI_CLASS_TEL &&
        step_off[i + 1] == step_off[i] + MI_SHIM_BYTES && step_len[i + 1] >= MI_TEL_BYTES) {
      p->tel_found = 1;
      p->shim_off  = step_off[i];
      p->tel_off   = step_off[i + 1];
      break;
    }
  }

  /* container map */
  for (c = 0; c < MI_CONTS; c++) {
    uint32_t map      = bank->cmap[c];
    int      instance = (int)((map >> 10) & (MI_HDRS - 1u));
    int      offset;
    uint32_t byte_mask;
    uint32_t value;
    int      b;

    if (((map >> 31) & 1u) == 0 || !p->hdr_valid[instance]) {
      continue;
    }
    offset = p->hdr_off[instance] + 4 * (int)((map >> 4) & 0x3Fu);
    if (offset + 4 > MI_WINDOW || (ended && offset + 4 > len)) {
      continue;
    }
    byte_mask = map & 0xFu;
    value     = window_word(&w, offset);
    for (b = 0; b < 4; b++) {
      if (((byte_mask >> (3 - b)) & 1u) == 0) {
        value &= ~(0xFFu << (24 - 8 * b));
      }
    }
    p->cont[c]      = value;
    p->loc_valid[c] = 1;
    p->loc_off[c]   = offset;
    p->loc_mask[c]  = (int)byte_mask;
  }
}
