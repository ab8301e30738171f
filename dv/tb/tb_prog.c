/* ------------------------------------------------------------------------- */
/* tb_prog.c : program writes recorded for the register master               */
/* ------------------------------------------------------------------------- */
#include <stdint.h>

#include "mi_driver.h"
#include "mi_model_int.h"

/* Imported by the testbench over DPI-C */
#ifdef __cplusplus
extern "C" {
#endif

/* ========================================================================= */
/* Recorded writes                                                           */
/* ========================================================================= */

#define TB_PROG_MAX 65536

static uint32_t prog_addr[TB_PROG_MAX];
static uint32_t prog_data[TB_PROG_MAX];
static int      prog_count;
static int      prog_overflow;

static void record_write(void *context, uint32_t addr, uint32_t data) {
  (void)context;
  if (prog_count < TB_PROG_MAX) {
    prog_addr[prog_count] = addr;
    prog_data[prog_count] = data;
    prog_count++;
  } else {
    prog_overflow = 1;
  }
}

static const mi_drv_bus_t record_bus = {record_write, 0};

void tb_prog_clear(void) {
  prog_count = 0;
  prog_overflow = 0;
}

/* Returns -1 when more writes were produced than could be kept */
int tb_prog_count(void) {
  return prog_overflow ? -1 : prog_count;
}

unsigned int tb_prog_addr(int index) {
  return (index >= 0 && index < prog_count) ? prog_addr[index] : 0;
}

unsigned int tb_prog_data(int index) {
  return (index >= 0 && index < prog_count) ? prog_data[index] : 0;
}

/* ========================================================================= */
/* Program pieces                                                            */
/* ========================================================================= */

/* The reduced parser holds the driver's reduced program only */
void tb_prog_default_parse(int bank, int shim_port, int dscp_value, int dscp_mask) {
#ifdef MI_REDUCED
  mi_drv_reduced_parse(&record_bus, bank, (uint16_t)shim_port, (uint8_t)dscp_value,
                       (uint8_t)dscp_mask);
#else
  mi_drv_default_parse(&record_bus, bank, (uint16_t)shim_port, (uint8_t)dscp_value,
                       (uint8_t)dscp_mask);
#endif
}

void tb_prog_bank_switch(void) {
  mi_drv_bank_switch(&record_bus);
}

void tb_prog_stage_enable(int stage, int enable) {
  mi_drv_stage_enable(&record_bus, stage, enable);
}

void tb_prog_stage_default(int stage, int action, const unsigned int *data) {
  mi_drv_stage_default(&record_bus, stage, action, (const uint32_t *)data);
}

void tb_prog_stage_keys(int stage, const unsigned int *em_sel, const unsigned int *em_mask,
                        const unsigned int *tcm_sel, const unsigned int *tcm_mask) {
  uint8_t em_word[4];
  uint8_t tcm_word[4];
  for (int k = 0; k < 4; k++) {
    em_word[k] = (uint8_t)em_sel[k];
    tcm_word[k] = (uint8_t)tcm_sel[k];
  }
  mi_drv_stage_keys(&record_bus, stage, em_word, (const uint32_t *)em_mask, tcm_word,
                    (const uint32_t *)tcm_mask);
}

void tb_prog_sal_ctrl(int stage, int index_word, int out_cont, int out_enable, int pred_bit,
                      int pred_enable) {
  mi_drv_stage_sal_ctrl(&record_bus, stage, index_word, out_cont, out_enable, pred_bit,
                        pred_enable);
}

void tb_prog_sal_instr(int stage, int number, unsigned long long instr) {
  mi_drv_stage_sal_instr(&record_bus, stage, number, (uint64_t)instr);
}

unsigned long long tb_prog_sal_word(unsigned int cmp_opnd, int cmp, unsigned int lo_opnd,
                                    int lo_true, int lo_false, unsigned int hi_opnd,
                                    int hi_true, int hi_false, int out_sel) {
  return mi_drv_sal_instr(cmp_opnd, cmp, lo_opnd, lo_true, lo_false, hi_opnd, hi_true,
                          hi_false, out_sel);
}

unsigned int tb_prog_opnd(int kind, int index) {
  return mi_drv_opnd(kind, index);
}

unsigned int tb_prog_op(int code, int dst, unsigned int a, unsigned int b, int pred) {
  return mi_drv_op(code, dst, a, b, pred);
}

void tb_prog_program(int stage, int number, const unsigned int *ops, int sal_enable,
                     int sal_instr) {
  mi_drv_program(&record_bus, stage, number, (const uint32_t *)ops, sal_enable, sal_instr);
}

void tb_prog_tcam(int stage, int entry, const unsigned int *value, const unsigned int *mask,
                  int valid, int action, const unsigned int *data) {
  mi_drv_tcam(&record_bus, stage, entry, (const uint32_t *)value, (const uint32_t *)mask, valid,
              action, (const uint32_t *)data);
}

void tb_prog_em_clear(void) {
  mi_drv_em_clear();
}

int tb_prog_em_insert(int stage, const unsigned int *key, int action, const unsigned int *data) {
  return mi_drv_em_insert(&record_bus, stage, (const uint32_t *)key, action,
                          (const uint32_t *)data);
}

void tb_prog_table_write(int table, int stage, int index, const unsigned int *words, int count) {
  mi_drv_table_write(&record_bus, table, stage, (uint32_t)index, (const uint32_t *)words, count);
}

void tb_prog_table_read(int table, int stage, int index) {
  mi_drv_table_read(&record_bus, table, stage, (uint32_t)index);
}

/* ========================================================================= */
/* Hashes for placing entries by hand                                        */
/* ========================================================================= */

int tb_prog_em_row(int bank, const unsigned int *key) {
  return (int)(mi_crc32_key(bank ? MI_EM_POLY1 : MI_EM_POLY0, (const uint32_t *)key) &
               (MI_EM_ROWS - 1u));
}

unsigned int tb_prog_flow_hash(const unsigned int *words, int count) {
  return mi_crc32_words(MI_EM_POLY0, (const uint32_t *)words, count);
}

#ifdef __cplusplus
}
#endif
