/* ------------------------------------------------------------------------- */
/* mi_model_edit.c : header edits, lengths, checksums and insertion          */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"

typedef struct {
  const uint8_t *before;
  uint8_t       *after;
  int            len;
} frame_pair_t;

static uint32_t word_at(const uint8_t *bytes, int len, int offset)
{
  uint32_t high = offset < len ? bytes[offset] : 0u;
  uint32_t low  = offset + 1 < len ? bytes[offset + 1] : 0u;

  return (high << 8) | low;
}

/* Adds ~old + new for every 16-bit word that changed in [start, end),
 * leaving out the checksum field itself. */
static uint64_t changed_words(const frame_pair_t *f, int start, int end, int skip)
{
  uint64_t sum = 0;
  int      offset;

  if (end > f->len) {
    end = f->len;
  }
  for (offset = start; offset < end; offset += 2) {
    uint32_t old_word;
    uint32_t new_word;

    if (offset == skip) {
      continue;
    }
    old_word = word_at(f->before, f->len, offset);
    new_word = word_at(f->after, f->len, offset);
    if (old_word != new_word) {
      sum += (~old_word & 0xFFFFu) + new_word;
    }
  }
  return sum;
}

static uint64_t inserted_words(const mi_edit_t *e, int count)
{
  uint64_t sum = 0;
  int      i;

  for (i = 0; i < count; i++) {
    sum += (e->md[i] >> 16) + (e->md[i] & 0xFFFFu);
  }
  return sum;
}

/* Nearest IP header in front of an L4 header */
static int enclosing_ip(const mi_edit_t *e, int l4_off, int *ip_class)
{
  int best = -1;
  int h;

  for (h = 0; h < MI_HDRS; h++) {
    const mi_hdr_t *hdr = &e->hdr[h];

    if (!hdr->valid || hdr->offset >= l4_off) {
      continue;
    }
    if (hdr->hclass != MI_CLASS_IPV4 && hdr->hclass != MI_CLASS_IPV6) {
      continue;
    }
    if (hdr->offset > best) {
      best      = hdr->offset;
      *ip_class = hdr->hclass;
    }
  }
  return best;
}

static uint32_t new_checksum(uint32_t old, uint64_t sum)
{
  return ~mi_cksum_fold((~old & 0xFFFFu) + sum) & 0xFFFFu;
}

static void update_l4(const frame_pair_t *f, const mi_edit_t *e, int off, int hclass,
                      int covers_insert, int words)
{
  int      field = off + (hclass == MI_CLASS_UDP ? 6 : 16);
  uint32_t old;
  uint32_t result;
  uint64_t sum;
  int      ip_class = 0;
  int      ip;

  if (field + 2 > f->len) {
    return;
  }
  if (hclass == MI_CLASS_UDP && mi_be16(&f->before[field]) == 0) {
    return;
  }

  sum = changed_words(f, off, f->len, field);

  /* pseudo-header addresses and length */
  ip = enclosing_ip(e, off, &ip_class);
  if (ip >= 0) {
    if (ip_class == MI_CLASS_IPV4) {
      sum += changed_words(f, ip + 12, ip + 20, -1);
    } else {
      sum += changed_words(f, ip + 8, ip + 40, -1);
    }
  }
  if (hclass == MI_CLASS_UDP) {
    sum += changed_words(f, off + 4, off + 6, -1);
  } else if (ip >= 0) {
    sum += changed_words(f, ip + (ip_class == MI_CLASS_IPV4 ? 2 : 4),
                         ip + (ip_class == MI_CLASS_IPV4 ? 4 : 6), -1);
  }
  if (covers_insert) {
    sum += inserted_words(e, words);
  }

  old    = mi_be16(&f->after[field]);
  result = new_checksum(old, sum);
  if (hclass == MI_CLASS_UDP && result == 0) {
    result = 0xFFFFu;
  }
  mi_put_be16(&f->after[field], (uint16_t)result);
}

static void update_ipv4(const frame_pair_t *f, int off)
{
  int      field = off + 10;
  int      end   = off + 4 * (f->before[off] & 0xF);
  uint32_t old;

  if (field + 2 > f->len) {
    return;
  }
  old = mi_be16(&f->after[field]);
  mi_put_be16(&f->after[field], (uint16_t)new_checksum(old, changed_words(f, off, end, field)));
}

static void add_length(uint8_t *bytes, int len, int offset, int add)
{
  if (offset + 2 <= len) {
    mi_put_be16(&bytes[offset], (uint16_t)(mi_be16(&bytes[offset]) + add));
  }
}

/* The carrier is the last UDP or TCP header in front of the shim. A TCP
 * carrier gets its DSCP back in the nearest IP header in front of it, with
 * the ECN bits kept. */
static void restore_carrier(const frame_pair_t *f, const mi_edit_t *e, int shim_off)
{
  uint32_t next;
  int      carrier  = -1;
  int      hclass   = MI_CLASS_OTHER;
  int      ip_class = 0;
  int      ip;
  int      h;

  if (shim_off + 4 > f->len) {
    return;
  }
  next = mi_be16(&f->before[shim_off + 2]);
  for (h = 0; h < MI_HDRS; h++) {
    const mi_hdr_t *hdr = &e->hdr[h];

    if (hdr->valid && hdr->offset < shim_off && hdr->offset > carrier &&
        (hdr->hclass == MI_CLASS_UDP || hdr->hclass == MI_CLASS_TCP)) {
      carrier = hdr->offset;
      hclass  = hdr->hclass;
    }
  }
  if (carrier < 0) {
    return;
  }
  if (hclass == MI_CLASS_UDP) {
    if (carrier + 4 <= f->len) {
      mi_put_be16(&f->after[carrier + 2], (uint16_t)next);
    }
    return;
  }
  ip = enclosing_ip(e, carrier, &ip_class);
  if (ip < 0 || ip + 2 > f->len) {
    return;
  }
  if (ip_class == MI_CLASS_IPV4) {
    f->after[ip + 1] = (uint8_t)(((next & 0x3Fu) << 2) | (f->after[ip + 1] & 0x03u));
  } else {
    f->after[ip]     = (uint8_t)((f->after[ip] & 0xF0u) | ((next >> 2) & 0x0Fu));
    f->after[ip + 1] = (uint8_t)(((next & 0x03u) << 6) | (f->after[ip + 1] & 0x3Fu));
  }
}

/* ========================================================================= */
/* Edit                                                                      */
/* ========================================================================= */

int mi_model_edit(const uint8_t *in, int len, const mi_edit_t *e, uint8_t *out)
{
  static uint8_t after[MI_MAX_BYTES + 64];
  frame_pair_t   f;
  int            order[MI_HDRS];
  int            count    = 0;
  int            shim_off  = -1;
  int            tel_off   = -1;
  int            words     = 0;
  int            block_end = -1;
  int            change    = 0;
  int            at;
  int            c;
  int            h;
  int            i;

  if (len < 0 || len > MI_MAX_BYTES) {
    mi_model_error("edit length out of range");
    return 0;
  }
  if (e->skip) {
    memmove(out, in, (size_t)len);
    return len;
  }
  memcpy(after, in, (size_t)len);
  f.before = in;
  f.after  = after;
  f.len    = len;

  /* telemetry block as the parse found it */
  if (e->shim_off >= 0) {
    shim_off = e->shim_off;
    tel_off  = shim_off + MI_SHIM_BYTES;
  }
  if (e->strip && shim_off >= 0) {
    block_end = shim_off + 4 * (e->strip_words < 0 ? 0 : e->strip_words);
    block_end = block_end > len ? len : block_end;
    change    = -(block_end - shim_off);
  } else if (e->insert && tel_off >= 0) {
    words  = e->words < 0 ? 0 : (e->words > MI_MAX_MD ? MI_MAX_MD : e->words);
    change = 4 * words;
  }

  /* write-back */
  for (c = 0; c < MI_CONTS; c++) {
    const mi_cont_t *cont = &e->cont[c];
    int              b;

    if (!cont->valid || !cont->dirty) {
      continue;
    }
    for (b = 0; b < 4; b++) {
      if (((cont->byte_mask >> (3 - b)) & 1) && cont->offset + b < len) {
        after[cont->offset + b] = (uint8_t)(cont->value >> (24 - 8 * b));
      }
    }
  }

  /* telemetry fields, or the carrier field of a strip */
  if (block_end >= 0) {
    restore_carrier(&f, e, shim_off);
  } else if (e->tel_edit && shim_off >= 0 && tel_off >= 0) {
    if (shim_off + 4 <= len) {
      mi_put_be32(&after[shim_off], e->shim_new);
    }
    if (tel_off + 4 <= len) {
      mi_put_be32(&after[tel_off], e->tel0_new);
    }
  }

  /* lengths in front of the shim */
  if (change != 0) {
    for (h = 0; h < MI_HDRS; h++) {
      const mi_hdr_t *hdr = &e->hdr[h];

      if (!hdr->valid || hdr->offset >= shim_off) {
        continue;
      }
      if (hdr->hclass == MI_CLASS_IPV4) {
        add_length(after, len, hdr->offset + 2, change);
      } else if (hdr->hclass == MI_CLASS_IPV6 || hdr->hclass == MI_CLASS_UDP) {
        add_length(after, len, hdr->offset + 4, change);
      }
    }
  }

  /* Removed words count as words changed to zero, which leaves the sums
   * that cover the block exact because the bytes behind it keep their
   * alignment */
  if (block_end >= 0) {
    memset(&after[shim_off], 0, (size_t)(block_end - shim_off));
  }

  /* checksums, innermost first so outer sums see the new inner fields */
  for (h = 0; h < MI_HDRS; h++) {
    if (e->hdr[h].valid) {
      order[count++] = h;
    }
  }
  for (i = 1; i < count; i++) {
    int key = order[i];
    int j   = i - 1;

    while (j >= 0 && e->hdr[order[j]].offset < e->hdr[key].offset) {
      order[j + 1] = order[j];
      j--;
    }
    order[j + 1] = key;
  }
  for (i = 0; i < count; i++) {
    const mi_hdr_t *hdr = &e->hdr[order[i]];

    if (block_end >= 0 && hdr->offset >= shim_off && hdr->offset < block_end) {
      continue;
    }
    if (hdr->hclass == MI_CLASS_IPV4) {
      update_ipv4(&f, hdr->offset);
    } else if (hdr->hclass == MI_CLASS_UDP || hdr->hclass == MI_CLASS_TCP) {
      update_l4(&f, e, hdr->offset, hdr->hclass, words > 0 && hdr->offset < shim_off, words);
    }
  }

  /* block removal */
  if (block_end >= 0) {
    memmove(out, after, (size_t)shim_off);
    memmove(&out[shim_off], &after[block_end], (size_t)(len - block_end));
    return len - (block_end - shim_off);
  }

  /* insertion behind the telemetry header */
  if (words == 0) {
    memmove(out, after, (size_t)len);
    return len;
  }
  at = tel_off + 8;
  if (at > len) {
    at = len;
  }
  memmove(out, after, (size_t)at);
  for (i = 0; i < words; i++) {
    mi_put_be32(&out[at + 4 * i], e->md[i]);
  }
  memmove(&out[at + 4 * words], &after[at], (size_t)(len - at));
  return len + 4 * words;
}
