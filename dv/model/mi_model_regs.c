/* ------------------------------------------------------------------------- */
/* mi_model_regs.c : reference model registers and table commands            */
/* ------------------------------------------------------------------------- */
#include <stdio.h>
#include <string.h>

#include "mi_model_int.h"

static mi_model_t model_state;
static mi_model_t saved_state[2];
mi_model_t       *mi_model = &model_state;

#define RESP_OKAY   0
#define RESP_SLVERR 2

/* TBL_STATUS bits */
#define TBL_BUSY   0x01u
#define TBL_DONE   0x02u
#define TBL_CORR   0x04u
#define TBL_UNCORR 0x08u
#define TBL_ERROR  0x10u

/* ========================================================================= */
/* Reset                                                                     */
/* ========================================================================= */

void mi_model_regs_reset(void)
{
  mi_model_t *m = mi_model;
  int         i;

  memset(m, 0, sizeof(*m));
  m->scrub_interval = 0x1000u;
  m->runt_limit     = 60u;
  m->giant_limit    = 9216u;
  m->util_interval  = 0x10000u;
  m->user_cont      = 0x3Fu;
  for (i = 0; i < MI_PORTS; i++) {
    m->mtu[i] = 9216u;
  }
}

void mi_model_reset(void)
{
  mi_model_regs_reset();
}

void mi_model_save(int slot)
{
  if (slot < 0 || slot > 1) {
    mi_model_error("save slot out of range");
    return;
  }
  memcpy(&saved_state[slot], mi_model, sizeof(*mi_model));
}

void mi_model_restore(int slot)
{
  if (slot < 0 || slot > 1) {
    mi_model_error("restore slot out of range");
    return;
  }
  memcpy(mi_model, &saved_state[slot], sizeof(*mi_model));
}

void mi_model_count(int counter)
{
  mi_model->counter[counter]++;
}

void mi_model_error(const char *what)
{
  mi_model->errors++;
  fprintf(stderr, "mi_model: %s\n", what);
}

int mi_model_irq(void)
{
  return (mi_model->irq_status & mi_model->irq_enable) != 0;
}

int mi_model_errors(void)
{
  return mi_model->errors;
}

static void clear_counters(void)
{
  mi_model_t *m = mi_model;
  int         s;

  memset(m->counter, 0, sizeof(m->counter));
  for (s = 0; s < MI_STAGES; s++) {
    m->stage[s].em_hit   = 0;
    m->stage[s].em_miss  = 0;
    m->stage[s].tcm_hit  = 0;
    m->stage[s].tcm_miss = 0;
  }
  mi_ecc_clear_counts();
}

/* RAM word behind a table entry, or -1 for a table held in registers */
static int table_ram(int table, int stage, uint32_t index, uint32_t *loc, uint32_t *addr)
{
  switch (table) {
    case 0:
      *loc  = index & 0xFFFFu;
      *addr = *loc;
      return MI_RAM_EM(stage, (index >> 16) & 1u);
    case 2:
      *loc  = index;
      *addr = index;
      return MI_RAM_TCM(stage);
    case 3:
      *loc  = index;
      *addr = index;
      return MI_RAM_ACT(stage);
    case 4:
      *loc  = index;
      *addr = index;
      return MI_RAM_SAL(stage);
    case 5:
      *loc  = index;
      *addr = index >> 2;
      return MI_RAM_FLOW;
    default:
      return -1;
  }
}

/* Writes store valid check bits. A read reports the ECC result in
 * TBL_STATUS and logs it. */
static uint32_t table_ecc(int write, int table, int stage, uint32_t index)
{
  uint32_t loc;
  uint32_t addr;
  int      ram = table_ram(table, stage, index, &loc, &addr);
  int      flips;

  if (ram < 0) {
    return 0;
  }
  if (write) {
    /* A flow record is merged into its word of four, so the write reads
     * the word and logs what it finds there first. Another record that
     * could not be corrected is stored invalid, as the scrub stores it. */
    if (table == 5) {
      mi_ecc_flow_word(loc, MI_FLOW_TABLE_WRITE);
      return 0;
    }
    mi_ecc_clear(ram, loc);
    return 0;
  }
  if (table == 5) {
    flips = mi_ecc_flow_word(loc, MI_FLOW_TABLE_READ);
  } else {
    flips = mi_ecc_read(ram, loc, addr, 0);
  }
  return flips == 1 ? TBL_CORR : flips == 2 ? TBL_UNCORR : 0u;
}

/* ========================================================================= */
/* Table commands                                                            */
/* ========================================================================= */

static int table_access(int write, int table, int stage_number, uint32_t index)
{
  mi_model_t     *m = mi_model;
  const uint32_t *w = m->tbl_wdata;
  uint32_t       *r = m->tbl_rdata;
  mi_stage_t     *stage;
  int             k;

  if (table <= 4 && stage_number >= MI_STAGES) {
    return 0;
  }
  stage = &m->stage[table <= 4 ? stage_number : 0];

  switch (table) {
    case 0: {
      uint32_t       bank = (index >> 16) & 1u;
      uint32_t       row  = (index >> 7) & 0x1FFu;
      uint32_t       way  = index & 7u;
      mi_em_entry_t *e;

      if (((index >> 3) & 0xFu) != 0 || way >= MI_EM_WAYS || row >= MI_EM_ROWS) {
        return 0;
      }
      e = &stage->em[bank][row][way];
      if (write) {
        for (k = 0; k < 4; k++) {
          e->key[k]  = w[k];
          e->data[k] = w[4 + k];
        }
        e->action = w[8] & 0x1Fu;
        e->valid  = (w[8] >> 31) & 1u;
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        for (k = 0; k < 4; k++) {
          r[k]     = e->key[k];
          r[4 + k] = e->data[k];
        }
        r[8] = e->action | (e->valid << 31);
      }
      return 1;
    }

    case 1: {
      mi_tcm_entry_t *e;

      if (index >= MI_TCM_ENTRIES) {
        return 0;
      }
      e = &stage->tcm[index];
      if (write) {
        for (k = 0; k < 4; k++) {
          e->value[k] = w[k];
          e->mask[k]  = w[4 + k];
        }
        e->valid = (w[8] >> 31) & 1u;
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        for (k = 0; k < 4; k++) {
          r[k]     = e->value[k];
          r[4 + k] = e->mask[k];
        }
        r[8] = e->valid << 31;
      }
      return 1;
    }

    case 2: {
      mi_tcm_entry_t *e;

      if (index >= MI_TCM_ENTRIES) {
        return 0;
      }
      e = &stage->tcm[index];
      if (write) {
        for (k = 0; k < 4; k++) {
          e->data[k] = w[k];
        }
        e->action = w[4] & 0x1Fu;
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        for (k = 0; k < 4; k++) {
          r[k] = e->data[k];
        }
        r[4] = e->action;
      }
      return 1;
    }

    case 3: {
      mi_prog_t *p;

      if (index >= MI_PROGS) {
        return 0;
      }
      p = &stage->prog[index];
      if (write) {
        for (k = 0; k < MI_OPS; k++) {
          p->ops[k] = w[k];
        }
        p->sal = w[16] & 0xFu;
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        for (k = 0; k < MI_OPS; k++) {
          r[k] = p->ops[k];
        }
        r[16] = p->sal;
      }
      return 1;
    }

    case 4:
      if (index >= MI_SAL_REGS) {
        return 0;
      }
      if (write) {
        stage->sal[index] = ((uint64_t)w[1] << 32) | w[0];
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        r[0] = (uint32_t)stage->sal[index];
        r[1] = (uint32_t)(stage->sal[index] >> 32);
      }
      return 1;

    case 5:
      if (index >= MI_FW_RECORDS) {
        return 0;
      }
      if (write) {
        m->flow[index] = ((uint64_t)w[1] << 32) | w[0];
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        r[0] = (uint32_t)m->flow[index];
        r[1] = (uint32_t)(m->flow[index] >> 32);
      }
      return 1;

    case 6: {
      mi_hyst_t *h;

      if (index >= MI_QUEUES) {
        return 0;
      }
      h = &m->hyst[index];
      if (write) {
        h->high   = ((uint64_t)(w[2] & 1u) << 32) | w[0];
        h->low    = ((uint64_t)((w[2] >> 1) & 1u) << 32) | w[1];
        h->metric = (w[2] >> 2) & 1u;
        h->enable = (w[2] >> 3) & 1u;
        h->state  = (w[2] >> 4) & 1u;
      } else {
        memset(r, 0, sizeof(m->tbl_rdata));
        r[0] = (uint32_t)h->high;
        r[1] = (uint32_t)h->low;
        r[2] = (uint32_t)((h->high >> 32) & 1u) | (uint32_t)(((h->low >> 32) & 1u) << 1) |
               (h->metric << 2) | (h->enable << 3) | (h->state << 4);
      }
      return 1;
    }

    default:
      return 0;
  }
}

static void table_command(uint32_t cmd)
{
  mi_model_t *m         = mi_model;
  uint32_t    operation = cmd & 3u;
  int         table     = (int)((cmd >> 4) & 0xFu);
  int         stage     = (int)((cmd >> 8) & 7u);
  int         ok        = 0;

  if (operation <= 1) {
    ok = table_access((int)operation, table, stage, m->tbl_index);
  }
  m->tbl_status = TBL_DONE | (ok ? table_ecc((int)operation, table, stage, m->tbl_index)
                                  : TBL_ERROR);

  /* A flow record that cannot be corrected reads as invalid, all zero */
  if (ok && operation == 0 && table == 5 && (m->tbl_status & TBL_UNCORR)) {
    m->tbl_rdata[0] = 0;
    m->tbl_rdata[1] = 0;
  }

  /* A held command shows busy alone until the caller completes it. A
   * refused command completes at once. */
  if (m->hold_commands && ok) {
    m->tbl_status_done = m->tbl_status;
    m->tbl_status      = TBL_BUSY;
    m->tbl_pending     = 1;
  }
}

void mi_model_hold_commands(int on)
{
  mi_model->hold_commands = on ? 1u : 0u;
}

void mi_model_command_done(int kind)
{
  mi_model_t *m = mi_model;

  if (kind == MI_PENDING_TABLE) {
    if (!m->tbl_pending) {
      mi_model_error("table command completed while none was pending");
      return;
    }
    m->tbl_status  = m->tbl_status_done;
    m->tbl_pending = 0;
  } else {
    if (!m->switch_pending) {
      mi_model_error("bank switch completed while none was pending");
      return;
    }
    m->switch_pending = 0;
  }
}

/* ========================================================================= */
/* Register decode                                                           */
/* ========================================================================= */

enum {
  ACC_NONE = 0,
  ACC_RW,
  ACC_RO,
  ACC_WO,
  ACC_W1C,
  ACC_BANK
};

typedef struct {
  int       access;
  uint32_t *reg;
  uint32_t  mask;
  uint32_t  value;
  int       bank;
} decode_t;

static decode_t rw(uint32_t *reg, uint32_t mask)
{
  decode_t d;

  d.access = ACC_RW;
  d.reg    = reg;
  d.mask   = mask;
  d.value  = 0;
  d.bank   = -1;
  return d;
}

static decode_t ro(uint32_t value)
{
  decode_t d;

  d.access = ACC_RO;
  d.reg    = 0;
  d.mask   = 0;
  d.value  = value;
  d.bank   = -1;
  return d;
}

static decode_t special(int access)
{
  decode_t d;

  d.access = access;
  d.reg    = 0;
  d.mask   = 0;
  d.value  = 0;
  d.bank   = -1;
  return d;
}

static uint32_t status_value(void)
{
  return ((mi_model->active_bank & 1u) << 1) | ((mi_model->switch_pending & 1u) << 2) |
         ((mi_model->tbl_pending & 1u) << 3);
}

static decode_t decode_bank(uint32_t addr)
{
  mi_model_t *m      = mi_model;
  int         b      = (int)((addr - MI_REG_BANK_BASE) / MI_REG_BANK_STRIDE);
  uint32_t    offset = (addr - MI_REG_BANK_BASE) % MI_REG_BANK_STRIDE;
  mi_bank_t  *bank   = &m->bank[b];
  decode_t    d      = special(ACC_NONE);

  if (offset < 32u * MI_PG_ENTRIES) {
    mi_pg_entry_t *e = &bank->pg[offset / 32u];

    switch (offset % 32u) {
      case 0x00: d = rw(&e->key, 0xFFFFFFFFu); break;
      case 0x04: d = rw(&e->keyx, 0x800003FFu); break;
      case 0x08: d = rw(&e->mask, 0xFFFFFFFFu); break;
      case 0x0C: d = rw(&e->maskx, 0x000003FFu); break;
      case 0x10: d = rw(&e->next, MI_PG_NEXT_MASK); break;
      case 0x14: d = rw(&e->len, 0x0077FFFFu); break;
      default:   d = rw(0, 0); break;
    }
  } else if (offset >= MI_BNK_CMAP && offset < MI_BNK_CMAP + 4u * MI_CONTS) {
    d = rw(&bank->cmap[(offset - MI_BNK_CMAP) / 4u], MI_CMAP_MASK);
  } else if (offset == MI_BNK_PRS_INIT) {
    d = rw(&bank->init, 0x00FFFFFFu);
  } else if (offset == MI_BNK_SHIM_PORT) {
    d = rw(&bank->shim_port, 0x0000FFFFu);
  } else if (offset == MI_BNK_SHIM_DSCP) {
    d = rw(&bank->shim_dscp, 0x00003F3Fu);
  } else {
    return d;
  }
  d.bank = b;
  return d;
}

static decode_t decode_stage(uint32_t addr)
{
  mi_stage_t *s      = &mi_model->stage[(addr - MI_REG_STAGE_BASE) / MI_REG_STAGE_STRIDE];
  uint32_t    offset = (addr - MI_REG_STAGE_BASE) % MI_REG_STAGE_STRIDE;

  if (offset == MI_STG_CTRL) {
    return rw(&s->ctrl, 0x1u);
  }
  if (offset == MI_STG_EM_KEY_SEL) {
    return rw(&s->em_sel, 0x7F7F7F7Fu);
  }
  if (offset >= MI_STG_EM_KEY_MASK && offset < MI_STG_EM_KEY_MASK + 16u) {
    return rw(&s->em_mask[(offset - MI_STG_EM_KEY_MASK) / 4u], 0xFFFFFFFFu);
  }
  if (offset == MI_STG_TCM_KEY_SEL) {
    return rw(&s->tcm_sel, 0x7F7F7F7Fu);
  }
  if (offset >= MI_STG_TCM_KEY_MASK && offset < MI_STG_TCM_KEY_MASK + 16u) {
    return rw(&s->tcm_mask[(offset - MI_STG_TCM_KEY_MASK) / 4u], 0xFFFFFFFFu);
  }
  if (offset == MI_STG_SAL_CTRL) {
    return rw(&s->sal_ctrl, 0x0F7F007Fu);
  }
  if (offset == MI_STG_DEFAULT_ACTION) {
    return rw(&s->default_action, 0x1Fu);
  }
  if (offset >= MI_STG_DEFAULT_DATA && offset < MI_STG_DEFAULT_DATA + 16u) {
    return rw(&s->default_data[(offset - MI_STG_DEFAULT_DATA) / 4u], 0xFFFFFFFFu);
  }
  if (offset >= MI_STG_SAL_INSTR && offset < MI_STG_SAL_INSTR + 8u * MI_SAL_INSTRS) {
    uint32_t i = (offset - MI_STG_SAL_INSTR) / 8u;

    if ((offset & 4u) == 0) {
      return rw(&s->sal_lo[i], 0xFFFFFFFFu);
    }
    return rw(&s->sal_hi[i], 0x00000FFFu);
  }
  return special(ACC_NONE);
}

static decode_t decode(uint32_t addr)
{
  mi_model_t *m = mi_model;

  if (addr & 3u) {
    return special(ACC_NONE);
  }

  /* global */
  switch (addr) {
    case MI_REG_ID:             return ro(MI_ID_VALUE);
    case MI_REG_VERSION:        return ro(MI_VERSION_VALUE);
    case MI_REG_CTRL:           return rw(&m->ctrl, 0x7u);
    case MI_REG_STATUS:         return ro(status_value());
    case MI_REG_IRQ_STATUS:     return special(ACC_W1C);
    case MI_REG_IRQ_ENABLE:     return rw(&m->irq_enable, 0x3Fu);
    case MI_REG_SCRUB_INTERVAL: return rw(&m->scrub_interval, 0xFFFFu);
    case MI_REG_COUNTER_CLEAR:  return special(ACC_WO);
    case MI_REG_BANK_SWITCH:    return special(ACC_WO);
    case MI_REG_ECC_UNCORR:     return special(ACC_W1C);
    case MI_REG_RUNT_LIMIT:     return rw(&m->runt_limit, 0x3FFFu);
    case MI_REG_GIANT_LIMIT:    return rw(&m->giant_limit, 0x3FFFu);
    case MI_REG_TBL_CMD:        return special(ACC_WO);
    case MI_REG_TBL_INDEX:      return rw(&m->tbl_index, 0x1FFFFu);
    case MI_REG_TBL_STATUS:     return ro(m->tbl_status);
    case MI_REG_NODE_ID:        return rw(&m->node_id, 0xFFFFFFFFu);
    case MI_REG_QAVG_K:         return rw(&m->qavg_k, 0xFu);
    case MI_REG_UTIL_K:         return rw(&m->util_k, 0xFu);
    case MI_REG_UTIL_INTERVAL:  return rw(&m->util_interval, 0xFFFFFFu);
    case MI_REG_TMD_USER_CONT:  return rw(&m->user_cont, 0x3Fu);
    case MI_REG_REPORT_BITMAP:  return rw(&m->report_bitmap, 0xFFFFu);
    case MI_REG_SINK_PORTS:     return rw(&m->sink_ports, 0xFFu);
    case MI_REG_FW_LAT_SHIFT:   return rw(&m->fw_lat_shift, 0x3Fu);
    case MI_REG_FW_DEPTH_SHIFT: return rw(&m->fw_depth_shift, 0x1Fu);
    case MI_REG_FW_LAT_DELTA:   return rw(&m->fw_lat_delta, 0xFFu);
    case MI_REG_FW_DEPTH_DELTA: return rw(&m->fw_depth_delta, 0xFFu);
    case MI_REG_FW_REFRESH:     return rw(&m->fw_refresh, 0x3FFFFFFFu);
    case MI_REG_FW_TIME_SHIFT:  return rw(&m->fw_time_shift, 0x1Fu);
    default:                    break;
  }

  /* table data */
  if (addr >= MI_REG_TBL_WDATA && addr < MI_REG_TBL_WDATA + 4u * MI_TBL_WORDS) {
    return rw(&m->tbl_wdata[(addr - MI_REG_TBL_WDATA) / 4u], 0xFFFFFFFFu);
  }
  if (addr >= MI_REG_TBL_RDATA && addr < MI_REG_TBL_RDATA + 4u * MI_TBL_WORDS) {
    return ro(m->tbl_rdata[(addr - MI_REG_TBL_RDATA) / 4u]);
  }

  /* telemetry and flow watch arrays */
  if (addr >= MI_REG_MTU && addr < MI_REG_MTU + 4u * MI_PORTS) {
    return rw(&m->mtu[(addr - MI_REG_MTU) / 4u], 0x3FFFu);
  }
  if (addr >= MI_REG_FW_HASH_SEL && addr < MI_REG_FW_HASH_SEL + 4u * MI_FW_HASH_SELS) {
    return rw(&m->fw_hash_sel[(addr - MI_REG_FW_HASH_SEL) / 4u], 0x8000003Fu);
  }

  /* collectors */
  if (addr >= MI_REG_RPT_BASE && addr < MI_REG_RPT_BASE + MI_REG_RPT_STRIDE * MI_COLLECTORS) {
    mi_collector_t *c      = &m->collector[(addr - MI_REG_RPT_BASE) / MI_REG_RPT_STRIDE];
    uint32_t        offset = (addr - MI_REG_RPT_BASE) % MI_REG_RPT_STRIDE;

    if (offset < 4u * MI_TEMPLATE_WORDS) {
      return rw(&c->templ[offset / 4u], 0xFFFFFFFFu);
    }
    if (offset == MI_RPT_RATE) {
      return rw(&c->rate, 0xFFFFFFFFu);
    }
    if (offset == MI_RPT_BURST) {
      return rw(&c->burst, 0xFFu);
    }
    if (offset == MI_RPT_SEQ) {
      return ro(c->seq);
    }
    return special(ACC_NONE);
  }

  /* counters */
  if (addr >= MI_REG_COUNTERS && addr < MI_REG_COUNTERS + 4u * MI_COUNTERS) {
    return ro(m->counter[(addr - MI_REG_COUNTERS) / 4u]);
  }
  if (addr >= MI_REG_STAGE_COUNTERS && addr < MI_REG_STAGE_COUNTERS + 16u * MI_STAGES) {
    const mi_stage_t *s = &m->stage[(addr - MI_REG_STAGE_COUNTERS) / 16u];

    switch ((addr - MI_REG_STAGE_COUNTERS) % 16u) {
      case 0x0: return ro(s->em_hit);
      case 0x4: return ro(s->em_miss);
      case 0x8: return ro(s->tcm_hit);
      default:  return ro(s->tcm_miss);
    }
  }

  /* ECC logs, where the RAMs of absent stages are outside the map */
  if (addr >= MI_REG_ECC_LOG && addr < MI_REG_ECC_LOG + 16u * MI_RAMS) {
    uint32_t ram = (addr - MI_REG_ECC_LOG) / 16u;

    if (ram >= (uint32_t)MI_RAM_EM(MI_STAGES, 0) && ram != MI_RAM_FLOW) {
      return special(ACC_NONE);
    }
    switch ((addr - MI_REG_ECC_LOG) % 16u) {
      case 0x0: return ro(m->ecc_corr[ram]);
      case 0x4: return ro(m->ecc_uncorr[ram]);
      case 0x8: return ro(m->ecc_addr[ram]);
      default:  return ro(m->ecc_info[ram]);
    }
  }

  if (addr >= MI_REG_STAGE_BASE && addr < MI_REG_STAGE_BASE + MI_REG_STAGE_STRIDE * MI_STAGES) {
    return decode_stage(addr);
  }
  if (addr >= MI_REG_BANK_BASE && addr < MI_REG_BANK_BASE + 2u * MI_REG_BANK_STRIDE) {
    return decode_bank(addr);
  }
  return special(ACC_NONE);
}

/* ========================================================================= */
/* Access                                                                    */
/* ========================================================================= */

/* The indirect registers are refused while a table command is busy, and a
 * bank switch or bank write while a switch is pending */
static int refused_while_pending(uint32_t addr, uint32_t data, const decode_t *d)
{
  const mi_model_t *m       = mi_model;
  int               command = addr == MI_REG_TBL_CMD || addr == MI_REG_TBL_INDEX ||
                              (addr >= MI_REG_TBL_WDATA &&
                               addr < MI_REG_TBL_WDATA + 4u * MI_TBL_WORDS);

  if (m->tbl_pending && command) {
    return 1;
  }
  if (m->switch_pending && (d->bank >= 0 || (addr == MI_REG_BANK_SWITCH && (data & 1u)))) {
    return 1;
  }
  return 0;
}

int mi_model_reg_write(uint32_t addr, uint32_t data, uint32_t strb)
{
  mi_model_t *m = mi_model;
  decode_t    d = decode(addr);

  if (d.access == ACC_NONE || (strb & 0xFu) != 0xFu) {
    return RESP_SLVERR;
  }
  if (d.bank >= 0 && (uint32_t)d.bank == m->active_bank) {
    return RESP_SLVERR;
  }
  if (refused_while_pending(addr, data, &d)) {
    return RESP_SLVERR;
  }

  switch (d.access) {
    case ACC_RW:
      if (d.reg != 0) {
        *d.reg = data & d.mask;
      }
      break;

    case ACC_W1C:
      if (addr == MI_REG_IRQ_STATUS) {
        m->irq_status &= ~data;
      } else if (addr == MI_REG_ECC_UNCORR) {
        m->ecc_uncorr_rams &= ~data;
      }
      break;

    case ACC_WO:
      if (addr == MI_REG_COUNTER_CLEAR && (data & 1u)) {
        clear_counters();
      } else if (addr == MI_REG_BANK_SWITCH && (data & 1u)) {
        m->active_bank ^= 1u;
        m->switch_pending = m->hold_commands;
      } else if (addr == MI_REG_TBL_CMD) {
        table_command(data);
      }
      break;

    default:
      break;
  }
  return RESP_OKAY;
}

int mi_model_reg_read(uint32_t addr, uint32_t *data)
{
  mi_model_t *m = mi_model;
  decode_t    d = decode(addr);

  *data = 0;
  switch (d.access) {
    case ACC_NONE:
      return RESP_SLVERR;
    case ACC_RW:
      *data = d.reg != 0 ? *d.reg : 0u;
      break;
    case ACC_RO:
      *data = d.value;
      break;
    case ACC_W1C:
      *data = addr == MI_REG_IRQ_STATUS ? m->irq_status : m->ecc_uncorr_rams;
      break;
    default:
      break;
  }
  return RESP_OKAY;
}
