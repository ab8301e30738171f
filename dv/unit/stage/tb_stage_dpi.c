/* ------------------------------------------------------------------------- */
/* tb_stage_dpi.c : reference model access for the stage testbench           */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

void tb_stage_reset(void)
{
  mi_model_reset();
}

int tb_stage_reg_write(unsigned int addr, unsigned int data)
{
  return mi_model_reg_write(addr, data, 0xFu);
}

int tb_stage_reg_read(unsigned int addr, unsigned int *data)
{
  uint32_t value = 0;
  int      resp  = mi_model_reg_read(addr, &value);

  *data = value;
  return resp;
}

/* Exact-match row of a masked key in one bank, key[0] holding bits 31:0 */
unsigned int tb_stage_em_row(int bank, const unsigned int *key)
{
  uint32_t words[4];
  int      k;

  for (k = 0; k < 4; k++) {
    words[k] = key[k];
  }
  return mi_crc32_key(bank ? MI_EM_POLY1 : MI_EM_POLY0, words) & (MI_EM_ROWS - 1u);
}

/* One frame through one stage: containers and the 17 metadata words in,
   containers, written marks and the control word out */
void tb_stage_run(int stage, unsigned int *cont, const unsigned int *md, unsigned int *dirty_lo,
                  unsigned int *dirty_hi, unsigned int *ctrl)
{
  mi_hv_t hv;
  int     i;

  memset(&hv, 0, sizeof(hv));
  for (i = 0; i < MI_CONTS; i++) {
    hv.cont[i] = cont[i];
  }
  for (i = 0; i < MI_MD_WORDS; i++) {
    hv.md[i] = md[i];
  }
  mi_stage_run(stage, &hv);
  for (i = 0; i < MI_CONTS; i++) {
    cont[i] = hv.cont[i];
  }
  *dirty_lo = (unsigned int)hv.dirty;
  *dirty_hi = (unsigned int)(hv.dirty >> 32);
  *ctrl     = hv.md[MI_MD_CTRL - MI_CONTS];
}

/* Per-stage lookup counters of the model */
void tb_stage_counts(int stage, unsigned int *em_hit, unsigned int *em_miss,
                     unsigned int *tcm_hit, unsigned int *tcm_miss)
{
  const mi_stage_t *s = &mi_model->stage[stage];

  *em_hit   = s->em_hit;
  *em_miss  = s->em_miss;
  *tcm_hit  = s->tcm_hit;
  *tcm_miss = s->tcm_miss;
}

#ifdef __cplusplus
}
#endif
