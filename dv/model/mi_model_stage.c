/* ------------------------------------------------------------------------- */
/* mi_model_stage.c : match-action stage and stateful ALU                    */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"

/* ========================================================================= */
/* Operands                                                                  */
/* ========================================================================= */

uint32_t mi_source_word(const mi_hv_t *hv, uint32_t index)
{
  index &= 0x7Fu;
  if (index < MI_CONTS) {
    return hv->cont[index];
  }
  if (index < MI_MD_BASE) {
    return 0;
  }
  if (index <= MI_MD_CTRL) {
    return hv->md[index - MI_MD_BASE];
  }
  return 0;
}

static uint32_t operand(const mi_hv_t *hv, const uint32_t data[4], uint32_t field)
{
  uint32_t kind  = (field >> 7) & 3u;
  uint32_t index = field & 0x7Fu;

  switch (kind) {
    case 0:  return mi_source_word(hv, index);
    case 1:  return data[index & 3u];
    case 2:  return index;
    default: return 0;
  }
}

static void build_key(const mi_hv_t *hv, uint32_t select, const uint32_t mask[4], uint32_t key[4])
{
  int k;

  /* source word 0 is key bits 127:96, held in key[3] */
  for (k = 0; k < 4; k++) {
    key[3 - k] = mi_source_word(hv, (select >> (8 * k)) & 0x7Fu) & mask[3 - k];
  }
}

/* ========================================================================= */
/* Lookups                                                                   */
/* ========================================================================= */

static const mi_em_entry_t *em_lookup(int stage_number, const uint32_t key[4], int *hit_bank,
                                      int *hit_way)
{
  static const uint32_t poly[MI_EM_BANKS] = {MI_EM_POLY0, MI_EM_POLY1};
  const mi_stage_t     *s = &mi_model->stage[stage_number];
  uint32_t              row[MI_EM_BANKS];
  uint32_t              bad[MI_EM_BANKS];
  int                   bank;
  int                   way;

  /* both banks are read on every lookup, so both log their errors */
  for (bank = 0; bank < MI_EM_BANKS; bank++) {
    row[bank] = mi_crc32_key(poly[bank], key) & (MI_EM_ROWS - 1u);
    bad[bank] = mi_ecc_em_row(stage_number, bank, row[bank]);
  }

  for (bank = 0; bank < MI_EM_BANKS; bank++) {
    for (way = 0; way < MI_EM_WAYS; way++) {
      const mi_em_entry_t *e = &s->em[bank][row[bank]][way];

      if ((bad[bank] >> way) & 1u) {
        continue;
      }
      if (e->valid && e->key[0] == key[0] && e->key[1] == key[1] && e->key[2] == key[2] &&
          e->key[3] == key[3]) {
        *hit_bank = bank;
        *hit_way  = way;
        return e;
      }
    }
  }
  *hit_bank = -1;
  *hit_way  = -1;
  return 0;
}

/* Every hitting entry is counted, so the cover points see priority at work.
 * An uncorrectable result of the winning entry makes the lookup a miss. */
static const mi_tcm_entry_t *tcm_lookup(int stage_number, const uint32_t key[4], int *hit_entry,
                                        int *matches)
{
  const mi_stage_t     *s     = &mi_model->stage[stage_number];
  const mi_tcm_entry_t *first = 0;
  int                   e;
  int                   k;

  *hit_entry = -1;
  *matches   = 0;
  for (e = 0; e < MI_TCM_ENTRIES; e++) {
    const mi_tcm_entry_t *t   = &s->tcm[e];
    int                   hit = t->valid != 0;

    for (k = 0; k < 4 && hit; k++) {
      if (((key[k] ^ t->value[k]) & t->mask[k]) != 0) {
        hit = 0;
      }
    }
    if (hit) {
      (*matches)++;
      if (!first) {
        first      = t;
        *hit_entry = e;
      }
    }
  }
  if (first && mi_ecc_read(MI_RAM_TCM(stage_number), (uint32_t)*hit_entry,
                           (uint32_t)*hit_entry, 0) == 2) {
    *hit_entry = -1;
    return 0;
  }
  return first;
}

/* ========================================================================= */
/* Stateful ALU                                                              */
/* ========================================================================= */

static int compare(uint32_t cmp, uint32_t lo, uint32_t value)
{
  switch (cmp) {
    case 0:  return 1;
    case 1:  return lo == value;
    case 2:  return lo != value;
    case 3:  return lo < value;
    case 4:  return lo >= value;
    case 5:  return lo > value;
    case 6:  return lo <= value;
    default: return 0;
  }
}

static uint32_t update(uint32_t code, uint32_t old, uint32_t value)
{
  switch (code) {
    case 1:  return value;
    case 2:  return old + value;
    case 3:  return old - value;
    case 4:  return old < value ? old : value;
    case 5:  return old > value ? old : value;
    case 6:  return 0;
    default: return old;
  }
}

/* ========================================================================= */
/* Stage                                                                     */
/* ========================================================================= */

void mi_stage_run(int stage_number, mi_hv_t *hv)
{
  mi_stage_run_traced(stage_number, hv, 0);
}

void mi_stage_run_traced(int stage_number, mi_hv_t *hv, mi_stage_cover_t *cover)
{
  mi_stage_cover_t      unused;
  mi_stage_t           *s = &mi_model->stage[stage_number];
  const mi_hv_t         in = *hv;
  const mi_em_entry_t  *em_hit;
  const mi_tcm_entry_t *tcm_hit;
  const mi_prog_t      *prog;
  uint32_t              key[4];
  uint32_t              data[4];
  uint32_t              action;
  uint32_t              ctrl_in = in.md[MI_MD_CTRL - MI_MD_BASE];
  uint32_t              ctrl    = ctrl_in;
  int                   hit;
  int                   k;
  int                   i;

  if (!cover) {
    cover = &unused;
  }
  memset(cover, 0, sizeof(*cover));
  cover->em_bank   = -1;
  cover->em_way    = -1;
  cover->tcm_entry = -1;
  cover->sal_instr = -1;
  if ((s->ctrl & 1u) == 0) {
    return;
  }
  cover->enabled = 1;

  /* lookups */
  build_key(&in, s->em_sel, s->em_mask, key);
  em_hit = em_lookup(stage_number, key, &cover->em_bank, &cover->em_way);
  build_key(&in, s->tcm_sel, s->tcm_mask, key);
  tcm_hit = tcm_lookup(stage_number, key, &cover->tcm_entry, &cover->tcm_matches);
  if (em_hit) {
    s->em_hit++;
  } else {
    s->em_miss++;
  }
  if (tcm_hit) {
    s->tcm_hit++;
  } else {
    s->tcm_miss++;
  }

  /* action selection */
  if (em_hit) {
    action = em_hit->action;
    for (k = 0; k < 4; k++) {
      data[k] = em_hit->data[k];
    }
  } else if (tcm_hit) {
    action = tcm_hit->action;
    for (k = 0; k < 4; k++) {
      data[k] = tcm_hit->data[k];
    }
  } else {
    action = s->default_action;
    for (k = 0; k < 4; k++) {
      data[k] = s->default_data[k];
    }
  }
  hit  = em_hit != 0 || tcm_hit != 0;
  prog = &s->prog[action & (MI_PROGS - 1u)];

  /* a program with an uncorrectable error does nothing */
  if (mi_ecc_read(MI_RAM_ACT(stage_number), action & (MI_PROGS - 1u), action & (MI_PROGS - 1u), 0) ==
      2) {
    return;
  }

  /* operations, higher number written last */
  for (i = 0; i < MI_OPS; i++) {
    uint32_t op   = prog->ops[i];
    uint32_t code = op & 0xFu;
    uint32_t dst  = (op >> 4) & 0x3Fu;
    uint32_t a    = operand(&in, data, (op >> 10) & 0x1FFu);
    uint32_t b    = operand(&in, data, (op >> 19) & 0x1FFu);
    uint32_t pred = (op >> 28) & 0xFu;
    uint32_t result;
    int      enabled;

    if (pred == 0) {
      enabled = 1;
    } else if (pred == 1) {
      enabled = hit;
    } else if (pred == 2) {
      enabled = !hit;
    } else if (pred >= 8) {
      enabled = (int)((ctrl_in >> (pred - 8)) & 1u);
    } else {
      enabled = 0;
    }
    if (!enabled) {
      cover->op_preds_off |= 1u << pred;
      continue;
    }
    cover->op_preds_on |= 1u << pred;
    cover->op_codes |= 1u << code;

    switch (code) {
      case 1:  result = b; break;
      case 2:  result = a; break;
      case 3:  result = a + b; break;
      case 4:  result = a - b; break;
      case 5:  result = a << (b & 31u); break;
      case 6:  result = a >> (b & 31u); break;
      case 7:  result = a < b ? a : b; break;
      case 8:  result = a > b ? a : b; break;
      case 9:
        ctrl = ((ctrl_in & ~a) | (b & a)) & MI_CTRL_WORD_MASK;
        continue;
      default:
        continue;
    }
    if (dst < MI_CONTS) {
      hv->cont[dst] = result;
      hv->dirty |= (uint64_t)1 << dst;
    }
  }

  /* stateful ALU after the operations, so its writes win */
  if ((prog->sal >> 3) & 1u) {
    uint32_t  index = mi_source_word(&in, s->sal_ctrl & 0x7Fu) & (MI_SAL_REGS - 1u);
    uint32_t  lo_w  = s->sal_lo[prog->sal & 7u];
    uint32_t  hi_w  = s->sal_hi[prog->sal & 7u];
    uint64_t  instr = ((uint64_t)hi_w << 32) | lo_w;
    uint64_t *reg   = &s->sal[index];
    uint64_t  raw   = 0;
    int       flips = mi_ecc_read(MI_RAM_SAL(stage_number), index, index, &raw);
    uint64_t  value = flips == 2 ? *reg ^ raw : *reg;
    uint32_t  lo    = (uint32_t)value;
    uint32_t  hi    = (uint32_t)(value >> 32);
    uint32_t  cmp_v = operand(&in, data, (uint32_t)(instr & 0x1FFu));
    uint32_t  lo_v  = operand(&in, data, (uint32_t)((instr >> 12) & 0x1FFu));
    uint32_t  hi_v  = operand(&in, data, (uint32_t)((instr >> 27) & 0x1FFu));
    int       p     = compare((uint32_t)((instr >> 9) & 7u), lo, cmp_v);
    uint32_t  lo_op = (uint32_t)(p ? (instr >> 21) & 7u : (instr >> 24) & 7u);
    uint32_t  hi_op = (uint32_t)(p ? (instr >> 36) & 7u : (instr >> 39) & 7u);
    uint32_t  lo_n  = update(lo_op, lo, lo_v);
    uint32_t  hi_n  = update(hi_op, hi, hi_v);
    uint32_t  out;

    switch ((instr >> 42) & 3u) {
      case 0:  out = lo; break;
      case 1:  out = lo_n; break;
      case 2:  out = hi; break;
      default: out = hi_n; break;
    }
    *reg = ((uint64_t)hi_n << 32) | lo_n;
    mi_ecc_clear(MI_RAM_SAL(stage_number), index);

    cover->sal_instr = (int)(prog->sal & 7u);
    cover->sal_cmp   = (int)((instr >> 9) & 7u);
    cover->sal_pred  = p;
    cover->sal_lo_op = (int)lo_op;
    cover->sal_hi_op = (int)hi_op;
    cover->sal_out   = (int)((instr >> 42) & 3u);
    cover->sal_index = index;

    if (((s->sal_ctrl >> 22) & 1u) && ((s->sal_ctrl >> 16) & 0x3Fu) < MI_CONTS) {
      uint32_t dst = (s->sal_ctrl >> 16) & 0x3Fu;

      hv->cont[dst] = out;
      hv->dirty |= (uint64_t)1 << dst;
    }
    if ((s->sal_ctrl >> 27) & 1u) {
      uint32_t bit = (s->sal_ctrl >> 24) & 7u;

      ctrl = (ctrl & ~(1u << bit)) | ((uint32_t)p << bit);
    }
  }

  hv->md[MI_MD_CTRL - MI_MD_BASE] = ctrl;
}
