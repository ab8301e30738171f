/* ------------------------------------------------------------------------- */
/* mi_model_rpt.c : token buckets and report requests                        */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"
#include "mi_model_rpt.h"

#define ONE_TOKEN   (1ull << 32)
#define LONG_GAP_NS (1ull << 32)
#define FIXED_BYTES 58
#define BEAT_BYTES  128

/* Bucket contents in units of 2^-32 tokens, and the time they were taken at */
static uint64_t bucket[MI_COLLECTORS];
static uint64_t bucket_ns[MI_COLLECTORS];

/* Reports placed in the report FIFO whose last beat has not left, oldest
 * first, as the beats each has not yet sent */
#define HELD_MAX (MI_RPT_FIFO + MI_RPT_PATH_BEATS)

static int held_beats[HELD_MAX];
static int held_first;
static int held;
static int held_total;

/* ========================================================================= */
/* Buckets                                                                   */
/* ========================================================================= */

void mi_model_rpt_reset(void)
{
  memset(bucket, 0, sizeof(bucket));
  memset(bucket_ns, 0, sizeof(bucket_ns));
  memset(held_beats, 0, sizeof(held_beats));
  held_first = 0;
  held       = 0;
  held_total = 0;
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

int mi_model_rpt_beats(int md_words, int clone_bytes)
{
  int words = md_words < 0 ? 0 : (md_words > MI_MAX_MD ? MI_MAX_MD : md_words);
  int clone = clone_bytes < 0 ? 0 : clone_bytes;

  clone = clone > MI_RPT_CLONE_MAX ? MI_RPT_CLONE_MAX : clone;

  return (FIXED_BYTES + 4 * words + clone + BEAT_BYTES - 1) / BEAT_BYTES;
}

int mi_model_rpt_request(const mi_rpt_req_t *req, uint64_t now_ns, int full, int follow,
                         mi_frame_out_t *out)
{
  mi_model_t *m     = mi_model;
  int         c     = req->collector & (MI_COLLECTORS - 1);
  int         beats = mi_model_rpt_beats(req->md_words, req->clone_bytes);
  uint64_t    need  = (uint64_t)beats * ONE_TOKEN;
  int         outcome;
  int         applied;

  out->has_report = 0;
  out->rpt_len    = 0;
  mi_model_rpt_advance(now_ns);

  if (!(m->ctrl & MI_CTRL_RPT)) {
    outcome = MI_RPT_DROP_OFF;
  } else if (bucket[c] < need) {
    outcome = MI_RPT_DROP_TOKEN;
  } else if (held_total + beats > MI_RPT_FIFO + MI_RPT_PATH_BEATS ||
             (full && held_total + beats > MI_RPT_FIFO)) {
    outcome = MI_RPT_DROP_FULL;
  } else {
    outcome = MI_RPT_SENT;
  }

  /* A caller that has reported a different outcome can have the model go
   * on from its own, so one error does not shift every later report */
  applied = follow >= MI_RPT_SENT && follow <= MI_RPT_DROP_OFF ? follow : outcome;
  switch (applied) {
    case MI_RPT_SENT:
      bucket[c] = bucket[c] >= need ? bucket[c] - need : 0;
      if (held < HELD_MAX) {
        held_beats[(held_first + held) % HELD_MAX] = beats;
        held++;
        held_total += beats;
      } else {
        mi_model_error("more reports held than the report FIFO has beats");
      }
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

void mi_model_rpt_beat_left(void)
{
  if (held == 0 || held_beats[held_first] < 2) {
    mi_model_error("report beat left that was never placed");
    return;
  }
  held_beats[held_first]--;
  held_total--;
}

void mi_model_rpt_left(void)
{
  if (held == 0) {
    mi_model_error("report left that was never placed");
    return;
  }
  held_total -= held_beats[held_first];
  held_first  = (held_first + 1) % HELD_MAX;
  held--;
}

int mi_model_rpt_held(void)
{
  return held;
}

int mi_model_rpt_held_beats(void)
{
  return held_total;
}
