/* ------------------------------------------------------------------------- */
/* mi_model_rpt.c : token buckets and report requests                        */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"
#include "mi_model_rpt.h"

#define ONE_TOKEN   (1ull << 32)
#define LONG_GAP_NS (1ull << 32)

/* Bucket contents in units of 2^-32 tokens, and the time they were taken at */
static uint64_t bucket[MI_COLLECTORS];
static uint64_t bucket_ns[MI_COLLECTORS];

/* Reports placed in the report FIFO whose last beat has not left */
static int held;

/* ========================================================================= */
/* Buckets                                                                   */
/* ========================================================================= */

void mi_model_rpt_reset(void)
{
  memset(bucket, 0, sizeof(bucket));
  memset(bucket_ns, 0, sizeof(bucket_ns));
  held = 0;
}

void mi_model_rpt_advance(uint64_t now_ns)
{
  const mi_model_t *m = mi_model;
  int               c;

  for (c = 0; c < MI_COLLECTORS; c++) {
    uint64_t size    = (uint64_t)(m->collector[c].burst & 0xFFu) << 32;
    uint64_t elapsed = now_ns > bucket_ns[c] ? now_ns - bucket_ns[c] : 0;
    uint64_t rate    = m->collector[c].rate;

    /* rate x elapsed fits in 64 bits below 2^32 ns, and passes any bucket
     * size beyond that */
    if (rate != 0 && elapsed >= LONG_GAP_NS) {
      bucket[c] = size;
    } else if (rate * elapsed >= size || bucket[c] >= size - rate * elapsed) {
      bucket[c] = size;
    } else {
      bucket[c] += rate * elapsed;
    }
    bucket_ns[c] = now_ns;
  }
}

/* A rate or burst write takes effect at now_ns, so the buckets fill at the
 * old setting up to then */
int mi_model_rpt_write(uint32_t addr, uint32_t data, uint64_t now_ns)
{
  mi_model_rpt_advance(now_ns);
  return mi_model_reg_write(addr, data, 0xFu);
}

/* ========================================================================= */
/* Requests                                                                  */
/* ========================================================================= */

int mi_model_rpt_request(const mi_rpt_req_t *req, uint64_t now_ns, int full, int follow,
                         mi_frame_out_t *out)
{
  mi_model_t *m = mi_model;
  int         c = req->collector & (MI_COLLECTORS - 1);
  int         outcome;
  int         applied;

  out->has_report = 0;
  out->rpt_len    = 0;
  mi_model_rpt_advance(now_ns);

  /* The FIFO can be full only with RPT_FIFO_DEPTH reports held, and must
   * be at RPT_FIFO_DEPTH + 5 */
  if (!(m->ctrl & MI_CTRL_RPT)) {
    outcome = MI_RPT_DROP_OFF;
  } else if (bucket[c] < ONE_TOKEN) {
    outcome = MI_RPT_DROP_TOKEN;
  } else if (held >= MI_RPT_FIFO + 5 || (full && held >= MI_RPT_FIFO)) {
    outcome = MI_RPT_DROP_FULL;
  } else {
    outcome = MI_RPT_SENT;
  }

  /* A caller that has reported a different outcome can have the model go
   * on from its own, so one error does not shift every later report */
  applied = follow >= MI_RPT_SENT && follow <= MI_RPT_DROP_OFF ? follow : outcome;
  switch (applied) {
    case MI_RPT_SENT:
      bucket[c] = bucket[c] >= ONE_TOKEN ? bucket[c] - ONE_TOKEN : 0;
      held++;
      mi_model_count(MI_CNT_RPT_SENT);
      mi_model_rpt_frame(req, out);
      break;
    case MI_RPT_DROP_TOKEN:
      mi_model_count(MI_CNT_RPT_DROP_TOKEN);
      break;
    case MI_RPT_DROP_FULL:
      mi_model_count(MI_CNT_RPT_DROP_FULL);
      break;
    default:
      mi_model_count(MI_CNT_RPT_DROP_OFF);
      break;
  }
  if (applied != MI_RPT_SENT) {
    m->irq_status |= MI_IRQ_RPT_DROP;
  }
  return outcome;
}

void mi_model_rpt_left(void)
{
  if (held == 0) {
    mi_model_error("report left that was never placed");
    return;
  }
  held--;
}

int mi_model_rpt_held(void)
{
  return held;
}
