/* ------------------------------------------------------------------------- */
/* mi_model_ecc.c : table RAM errors and the ECC log                         */
/* ------------------------------------------------------------------------- */
#include <stdio.h>

#include "mi_model_int.h"

#define ECC_ADDR_MASK   0xFFFFu
#define ECC_SYN_MASK    0x3FFu
#define ECC_INFO_UNCORR 0x10000u

/* ========================================================================= */
/* Faults                                                                    */
/* ========================================================================= */

static mi_fault_t *find_fault(int ram, uint32_t loc)
{
  int i;

  for (i = 0; i < mi_model->faults; i++) {
    if (mi_model->fault[i].ram == ram && mi_model->fault[i].loc == loc) {
      return &mi_model->fault[i];
    }
  }
  return 0;
}

void mi_model_ecc_inject(int ram, uint32_t loc, int flips, uint32_t syndrome, uint64_t raw_xor)
{
  mi_model_t *m = mi_model;
  mi_fault_t *f = find_fault(ram, loc);

  if (ram < 0 || ram >= MI_RAMS || flips < 1 || flips > 2) {
    mi_model_error("fault out of range");
    return;
  }
  if (f != 0) {
    mi_model_error("second fault on one word");
    return;
  }
  if (m->faults >= MI_FAULTS) {
    mi_model_error("too many faults");
    return;
  }
  f           = &m->fault[m->faults++];
  f->ram      = ram;
  f->loc      = loc;
  f->flips    = flips;
  f->syndrome = syndrome;
  f->raw_xor  = raw_xor;
}

void mi_ecc_clear(int ram, uint32_t loc)
{
  mi_model_t *m = mi_model;
  mi_fault_t *f = find_fault(ram, loc);

  if (f != 0) {
    *f = m->fault[--m->faults];
  }
}

int mi_model_ecc_faults(void)
{
  return mi_model->faults;
}

/* ========================================================================= */
/* Log                                                                       */
/* ========================================================================= */

/* One read of a word: each count rises by one at most, and the log shows
 * the syndrome of the fault given */
static void log_word(int ram, int corrected, int uncorrected, const mi_fault_t *shown,
                     uint32_t addr)
{
  mi_model_t *m = mi_model;

  if (corrected) {
    m->ecc_corr[ram]++;
    m->irq_status |= MI_IRQ_ECC_CORR;
  }
  if (uncorrected) {
    m->ecc_uncorr[ram]++;
    m->irq_status |= MI_IRQ_ECC_UNCORR;
    m->ecc_uncorr_rams |= 1u << ram;
  }
  m->ecc_addr[ram] = addr & ECC_ADDR_MASK;
  m->ecc_info[ram] = (shown->syndrome & ECC_SYN_MASK) | (shown->flips == 2 ? ECC_INFO_UNCORR : 0u);
}

static void log_event(int ram, const mi_fault_t *f, uint32_t addr)
{
  log_word(ram, f->flips == 1, f->flips == 2, f, addr);
}

/* One word read and used: returns its flip count and logs it */
int mi_ecc_read(int ram, uint32_t loc, uint32_t addr, uint64_t *raw_xor)
{
  const mi_fault_t *f = find_fault(ram, loc);

  if (raw_xor != 0) {
    *raw_xor = 0;
  }
  if (f == 0) {
    return 0;
  }
  log_event(ram, f, addr);
  if (raw_xor != 0) {
    *raw_xor = f->raw_xor;
  }
  return f->flips;
}

/* A lookup reads the five ways of a row as one event, shown by the first
 * uncorrectable way, or else by the first corrected one. Nothing is written
 * back. Returns the ways with an uncorrectable error. */
uint32_t mi_ecc_em_row(int stage, int bank, uint32_t row)
{
  int               ram         = MI_RAM_EM(stage, bank);
  uint32_t          bad         = 0;
  const mi_fault_t *corrected   = 0;
  const mi_fault_t *uncorrected = 0;
  uint32_t          way;

  for (way = 0; way < MI_EM_WAYS; way++) {
    const mi_fault_t *f = find_fault(ram, (row << 7) | way);

    if (f == 0) {
      continue;
    }
    if (f->flips == 2) {
      bad |= 1u << way;
      if (uncorrected == 0) {
        uncorrected = f;
      }
    } else if (corrected == 0) {
      corrected = f;
    }
  }
  if (corrected == 0 && uncorrected == 0) {
    return 0;
  }
  log_word(ram, corrected != 0, uncorrected != 0, uncorrected != 0 ? uncorrected : corrected,
           uncorrected != 0 ? uncorrected->loc : corrected->loc);
  return bad;
}

/* Every access reads the whole flow-record word of four records, and a
 * frame, a table write or a scrub writes it all back. The word is one
 * event, shown by its first uncorrectable record, or else by its first
 * corrected one. The write-back stores every uncorrectable record invalid,
 * except a record that a table write has just stored. Returns the flip
 * count of the record given. */
int mi_ecc_flow_word(uint32_t record, mi_flow_access_t access)
{
  mi_model_t       *m           = mi_model;
  uint32_t          first       = record & ~(MI_FW_PER_WORD - 1u);
  const mi_fault_t *own         = find_fault(MI_RAM_FLOW, record);
  int               flips       = own != 0 ? own->flips : 0;
  const mi_fault_t *corrected   = 0;
  const mi_fault_t *uncorrected = 0;
  uint32_t          k;

  for (k = first; k < first + MI_FW_PER_WORD; k++) {
    const mi_fault_t *f = find_fault(MI_RAM_FLOW, k);

    if (f == 0) {
      continue;
    }
    if (f->flips == 2 && uncorrected == 0) {
      uncorrected = f;
    } else if (f->flips == 1 && corrected == 0) {
      corrected = f;
    }
  }
  if (corrected == 0 && uncorrected == 0) {
    return 0;
  }
  log_word(MI_RAM_FLOW, corrected != 0, uncorrected != 0,
           uncorrected != 0 ? uncorrected : corrected, first / MI_FW_PER_WORD);
  if (access == MI_FLOW_TABLE_READ) {
    return flips;
  }

  /* write back */
  for (k = first; k < first + MI_FW_PER_WORD; k++) {
    const mi_fault_t *f = find_fault(MI_RAM_FLOW, k);

    if (f != 0 && f->flips == 2 && !(access == MI_FLOW_TABLE_WRITE && k == record)) {
      m->flow[k] = 0;
    }
    mi_ecc_clear(MI_RAM_FLOW, k);
  }
  return flips;
}

void mi_ecc_clear_counts(void)
{
  int r;

  for (r = 0; r < MI_RAMS; r++) {
    mi_model->ecc_corr[r]   = 0;
    mi_model->ecc_uncorr[r] = 0;
  }
}

/* ========================================================================= */
/* Lookups for the tests                                                     */
/* ========================================================================= */

/* Table index of the exact-match entry holding the key, or -1 */
int mi_model_em_locate(int stage, const uint32_t key[4])
{
  const mi_stage_t *s = &mi_model->stage[stage];
  int               bank;
  int               row;
  int               way;

  for (bank = 0; bank < MI_EM_BANKS; bank++) {
    for (row = 0; row < MI_EM_ROWS; row++) {
      for (way = 0; way < MI_EM_WAYS; way++) {
        const mi_em_entry_t *e = &s->em[bank][row][way];

        if (e->valid && e->key[0] == key[0] && e->key[1] == key[1] && e->key[2] == key[2] &&
            e->key[3] == key[3]) {
          return (bank << 16) | (row << 7) | way;
        }
      }
    }
  }
  return -1;
}

/* Index of the nth valid flow record, or -1 */
int mi_model_fw_valid(int nth)
{
  int r;

  for (r = 0; r < MI_FW_RECORDS; r++) {
    if ((mi_model->flow[r] >> 63) & 1u) {
      if (nth-- == 0) {
        return r;
      }
    }
  }
  return -1;
}

/* A scrub slot read the word: it logs the error and writes back a word it
 * could correct. A flow record is always written back, an uncorrectable one
 * as invalid. */
void mi_model_ecc_scrub(int ram, uint32_t loc, uint32_t addr)
{
  int result;

  if (ram == MI_RAM_FLOW) {
    mi_ecc_flow_word(loc, MI_FLOW_WRITE_BACK);
    return;
  }
  result = mi_ecc_read(ram, loc, addr, 0);
  if (result == 1) {
    mi_ecc_clear(ram, loc);
  }
}
