/* ------------------------------------------------------------------------- */
/* mi_model_rpt.h : report requests at the report unit                       */
/* ------------------------------------------------------------------------- */
#ifndef MI_MODEL_RPT_H
#define MI_MODEL_RPT_H

#include <stdint.h>

#include "mi_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Outcome of one request, in the order the report unit counts them */
enum {
  MI_RPT_SENT       = 0,
  MI_RPT_DROP_TOKEN = 1,
  MI_RPT_DROP_FULL  = 2,
  MI_RPT_DROP_OFF   = 3
};

/* One request as the deparser hands it over. The clone is already cut to
 * at most 128 bytes, and the model takes its length as the received
 * length. */
typedef struct {
  int      collector;
  uint32_t reasons;
  int      md_words;
  uint32_t md[12];
  int      clone_bytes;
  uint8_t  clone[128];
  uint32_t qid;
  uint32_t hdr_len;
} mi_rpt_req_t;

/* Token buckets and the count of reports placed and not yet sent. The
 * buckets live outside mi_model_t, so save and restore leave them alone. */
void mi_model_rpt_reset(void);
void mi_model_rpt_advance(uint64_t now_ns);
int  mi_model_rpt_write(uint32_t addr, uint32_t data, uint64_t now_ns);

/* Returns the outcome the specification gives. full tells whether the
 * caller found the report FIFO full, which the model takes only where the
 * specification leaves it open, between RPT_FIFO_DEPTH and RPT_FIFO_DEPTH
 * + 5 reports held. With follow set to an outcome, the model state goes on
 * from that outcome in place of its own, and out holds the report if it is
 * MI_RPT_SENT. A follow of -1 takes the model's own outcome. */
int  mi_model_rpt_request(const mi_rpt_req_t *req, uint64_t now_ns, int full, int follow,
                          mi_frame_out_t *out);
void mi_model_rpt_left(void);
int  mi_model_rpt_held(void);

/* Report frame of one request, from the report code of mi_model_frame.c */
void mi_model_rpt_frame(const mi_rpt_req_t *req, mi_frame_out_t *out);

#ifdef __cplusplus
}
#endif

#endif
