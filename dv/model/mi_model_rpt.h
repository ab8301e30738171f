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

/* One request as the deparser hands it over, with its clone already cut
 * to the first 128 bytes of the frame or, for a sink export, to the end of
 * the telemetry block */
typedef struct {
  int      collector;
  uint32_t reasons;
  int      md_words;
  uint32_t md[12];
  int      clone_bytes;
  uint8_t  clone[MI_RPT_CLONE_MAX];
  uint32_t qid;
  uint32_t hdr_len;
} mi_rpt_req_t;

/* Token buckets and the beats of reports placed and not yet sent. The
 * buckets live outside mi_model_t, so save and restore leave them alone. */
void mi_model_rpt_reset(void);
int  mi_model_rpt_write(uint32_t addr, uint32_t data, uint64_t now_ns, uint64_t cap_ns);

/* Beats behind the report FIFO that have left it and not yet been
 * accepted at the port: the output slice of two beats */
#define MI_RPT_PATH_BEATS 2

/* Admitted reports that can wait to be built. A request that finds that
 * many is dropped for a full FIFO. */
#define MI_RPT_QUEUE 8

/* Beats of a report of the given metadata words and clone bytes */
int mi_model_rpt_beats(int md_words, int clone_bytes);

/* Returns the outcome the specification gives. The bucket is capped at its
 * size up to cap_ns, the time of the cycle before the request's, and the
 * gain from there to now_ns is added uncapped. A report of b beats needs b
 * tokens of that level, at most RPT_BURST of which can be used, and b free
 * beats in the FIFO. The take is subtracted and the result capped at now_ns.
 * A cap_ns equal to now_ns caps the whole gain. The model counts
 * the beats held, placed and not yet accepted at the port, and takes the
 * caller's full only where the specification leaves it open: the report
 * fits for sure while held + b is at most RPT_FIFO_BEATS and fewer than
 * MI_RPT_QUEUE reports are held, and can never fit past RPT_FIFO_BEATS +
 * MI_RPT_PATH_BEATS. With follow set to an outcome, the model state goes on
 * from that outcome in place of its own, and out holds the report if it is
 * MI_RPT_SENT. A follow of -1 takes the model's own outcome. */
int  mi_model_rpt_request(const mi_rpt_req_t *req, uint64_t now_ns, uint64_t cap_ns,
                          int full, int follow, mi_frame_out_t *out);

/* A beat of the oldest held report accepted at the port: rpt_beat_left for
 * every beat but its last, rpt_left for its last. held counts reports and
 * held_beats their beats not yet accepted. */
void mi_model_rpt_beat_left(void);
void mi_model_rpt_left(void);
int  mi_model_rpt_held(void);
int  mi_model_rpt_held_beats(void);

/* Report frame of one request, from the report code of mi_model_frame.c */
void mi_model_rpt_frame(const mi_rpt_req_t *req, mi_frame_out_t *out);

#ifdef __cplusplus
}
#endif

#endif
