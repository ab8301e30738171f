/* ------------------------------------------------------------------------- */
/* mi_model_rpt_dpi.c : DPI-C wrappers of the report request model           */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model.h"
#include "mi_model_rpt.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

static mi_frame_out_t rpt_out;
static uint8_t        rpt_clone[MI_RPT_CLONE_MAX];

void mi_dpi_rpt_reset(void)
{
  mi_model_reset();
  mi_model_rpt_reset();
}

int mi_dpi_rpt_write(unsigned int addr, unsigned int data, unsigned long long now_ns,
                     unsigned long long cap_ns)
{
  return mi_model_rpt_write(addr, data, now_ns, cap_ns);
}

/* Clone bytes 128 x beat to 128 x beat + 127 of the next request, byte 0 in
 * bits 7:0 of word 0. The request's own clone argument gives beat 0. */
void mi_dpi_rpt_clone_beat(int beat, const unsigned int *data)
{
  int i;

  for (i = 0; i < 128 && beat >= 0 && 128 * beat + i < MI_RPT_CLONE_MAX; i++) {
    rpt_clone[128 * beat + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  }
}

int mi_dpi_rpt_request(int collector, unsigned int reasons, int md_words, const unsigned int *md,
                       int clone_bytes, const unsigned int *clone, unsigned int qid,
                       unsigned int hdr_len, unsigned long long now_ns, unsigned long long cap_ns,
                       int full, int follow)
{
  mi_rpt_req_t req;
  int          i;

  memset(&req, 0, sizeof(req));
  req.collector   = collector;
  req.reasons     = reasons;
  req.md_words    = md_words < 0 ? 0 : md_words > 12 ? 12 : md_words;
  req.clone_bytes = clone_bytes < 0 ? 0 : clone_bytes > MI_RPT_CLONE_MAX ? MI_RPT_CLONE_MAX
                                                                        : clone_bytes;
  req.qid         = qid;
  req.hdr_len     = hdr_len;
  for (i = 0; i < 12; i++) {
    req.md[i] = md[i];
  }
  memcpy(req.clone, rpt_clone, sizeof(req.clone));
  for (i = 0; i < 128; i++) {
    req.clone[i] = (uint8_t)(clone[i / 4] >> (8 * (i % 4)));
  }
  return mi_model_rpt_request(&req, now_ns, cap_ns, full, follow, &rpt_out);
}

int mi_dpi_rpt_req_len(void)
{
  return rpt_out.has_report ? rpt_out.rpt_len : 0;
}

int mi_dpi_rpt_req_byte(int index)
{
  return index >= 0 && index < rpt_out.rpt_len ? rpt_out.rpt[index] : 0;
}

void mi_dpi_rpt_beat_left(void)
{
  mi_model_rpt_beat_left();
}

void mi_dpi_rpt_left(void)
{
  mi_model_rpt_left();
}

int mi_dpi_rpt_held(void)
{
  return mi_model_rpt_held();
}

int mi_dpi_rpt_held_beats(void)
{
  return mi_model_rpt_held_beats();
}

#ifdef __cplusplus
}
#endif
