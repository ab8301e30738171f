/* ------------------------------------------------------------------------- */
/* mi_model_rpt.c : token buckets and report requests                        */
/* ------------------------------------------------------------------------- */
#include <string.h>

#include "mi_model_int.h"
#include "mi_model_rpt.h"

#define ONE_TOKEN     (1ull << 32)
#define LONG_GAP_NS   (1ull << 32)
#define LONG_GAP_GAIN (1ull << 62)
#define FIXED_BYTES   58
#define BEAT_BYTES    128

/* Bucket contents in units of 2^-32 tokens at bucket_ns, capped at the
 * bucket size up to capped_ns and holding the gain since then uncapped */
static uint64_t bucket[MI_COLLECTORS];
static uint64_t bucket_ns[MI_COLLECTORS];
static uint64_t capped_ns[MI_COLLECTORS];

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
  memset(capped_ns, 0, sizeof(capped_ns));
  memset(held_beats, 0, sizeof(held_beats));
  held_first = 0;
  held       = 0;
  held_total = 0;
}

static uint64_t bucket_size(int c)
{
  return (uint64_t)(mi_model->collector[c].burst & 0xFFu) << 32;
}

/* rate x elapsed fits in 64 bits below 2^32 ns, and passes any bucket size
 * beyond that */
static uint64_t bucket_gain(int c, uint64_t from_ns, uint64_t to_ns)
{
  uint64_t rate    = mi_model->collector[c].rate;
  uint64_t elapsed = to_ns > from_ns ? to_ns - from_ns : 0;

  if (rate != 0 && elapsed >= LONG_GAP_NS) {
    return LONG_GAP_GAIN;
  }
  return rate * elapsed;
}

static uint64_t capped(int c, uint64_t level)
{
  uint64_t size = bucket_size(c);

  return level < size ? level : size;
}

static uint64_t add_gain(uint64_t level, uint64_t gain)
{
  return level + (gain < LONG_GAP_GAIN ? gain : LONG_GAP_GAIN);
}

/* Fills one bucket with the cap applied up to cap_ns and the gain from
 * there to now_ns added uncapped. Capping once a cycle and capping
 * throughout give the same level, because the gain is never negative. */
static void bucket_fill(int c, uint64_t cap_ns, uint64_t now_ns)
{
  uint64_t cap_to = cap_ns < now_ns ? cap_ns : now_ns;

  if (cap_to >= bucket_ns[c]) {
    bucket[c]    = capped(c, add_gain(bucket[c], bucket_gain(c, bucket_ns[c], cap_to)));
    bucket_ns[c] = cap_to;
    capped_ns[c] = cap_to;
  } else if (cap_to > capped_ns[c]) {
    /* A cap time inside the uncapped span, which calls one cycle apart
     * never give: the cap is applied to the whole span */
    bucket[c]    = capped(c, bucket[c]);
    capped_ns[c] = bucket_ns[c];
  }
  if (now_ns > bucket_ns[c]) {
    bucket[c]    = add_gain(bucket[c], bucket_gain(c, bucket_ns[c], now_ns));
    bucket_ns[c] = now_ns;
  }
}

/* A rate or burst write sets the setting for the gain from now_ns on, so
 * the buckets fill at the old setting up to then, with the gain since
 * cap_ns left uncapped */
int mi_model_rpt_write(uint32_t addr, uint32_t data, uint64_t now_ns, uint64_t cap_ns)
{
  int c;

  for (c = 0; c < MI_COLLECTORS; c++) {
    bucket_fill(c, cap_ns, now_ns);
  }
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

int mi_model_rpt_request(const mi_rpt_req_t *req, uint64_t now_ns, uint64_t cap_ns, int full,
                         int follow, mi_frame_out_t *out)
{
  mi_model_t *m     = mi_model;
  int         c     = req->collector & (MI_COLLECTORS - 1);
  int         beats = mi_model_rpt_beats(req->md_words, req->clone_bytes);
  uint64_t    need  = (uint64_t)beats * ONE_TOKEN;
  uint64_t    size  = bucket_size(c);
  uint64_t    level;
  int         outcome;
  int         applied;

  out->has_report = 0;
  out->rpt_len    = 0;

  bucket_fill(c, cap_ns, now_ns);
  level = bucket[c];

  if (!(m->ctrl & MI_CTRL_RPT)) {
    outcome = MI_RPT_DROP_OFF;
  } else if (level < need || size < need) {
    outcome = MI_RPT_DROP_TOKEN;
  } else if (held_total + beats > MI_RPT_FIFO + MI_RPT_PATH_BEATS ||
             (full && (held_total + beats > MI_RPT_FIFO || held >= MI_RPT_QUEUE))) {
    outcome = MI_RPT_DROP_FULL;
  } else {
    outcome = MI_RPT_SENT;
  }

  /* A caller that has reported a different outcome can have the model go
   * on from its own, so one error does not shift every later report */
  applied = follow >= MI_RPT_SENT && follow <= MI_RPT_DROP_OFF ? follow : outcome;
  switch (applied) {
    case MI_RPT_SENT:
      level = level >= need ? level - need : 0;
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

  /* The cap of the request's own cycle follows its take */
  bucket[c]    = capped(c, level);
  capped_ns[c] = bucket_ns[c];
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
