#include "vp_model.h"

static uint64_t sub_of(vp_ts_t ts) { return ((uint64_t)ts.ns << VP_FRAC_W) + ts.frac; }

uint64_t vp_cal_ratio(int32_t alpha)
{
  __int128 num = ((__int128)(((int64_t)1 << 32) + alpha)) << 35;
  __int128 den = ((int64_t)1 << 33) + alpha;

  return (uint64_t)((num + den) / (2 * den));
}

void vp_cal_init(vp_cal_t *cal, int log2, int32_t alpha)
{
  memset(cal, 0, sizeof(*cal));
  cal->log2 = log2;
  cal->ratio = vp_cal_ratio(alpha);
  cal->last_ne = -1;
}

void vp_cal_set_alpha(vp_cal_t *cal, int32_t alpha) { cal->ratio = vp_cal_ratio(alpha); }

uint32_t vp_cal_setpoint_of(int64_t delay_ms, int log2)
{
  uint64_t cycle = (uint64_t)delay_ms & ((1u << VP_CYCLE_SUB_W) - 1);
  uint64_t half = 1ull << (VP_CYCLE_SUB_W - 1 - log2);

  return (uint32_t)(((cycle + half) >> (VP_CYCLE_SUB_W - log2)) & ((1u << log2) - 1));
}

static int64_t median_of(const vp_cal_t *cal)
{
  int64_t sorted[VP_MEDIAN_MAX];
  int count = cal->count;

  memcpy(sorted, cal->history, sizeof(int64_t) * (size_t)count);
  for (int i = 1; i < count; i++) {
    int64_t value = sorted[i];
    int j = i - 1;

    while (j >= 0 && sorted[j] > value) {
      sorted[j + 1] = sorted[j];
      j--;
    }
    sorted[j + 1] = value;
  }
  return sorted[(count - 1) >> 1];
}

static void history_push(vp_cal_t *cal, int64_t value)
{
  if (cal->count == cal->last_ne) {
    memmove(&cal->history[0], &cal->history[1], sizeof(int64_t) * (size_t)(cal->count - 1));
    cal->count--;
  }
  cal->history[cal->count++] = value;
}

// own time minus master time at the edge of the whole t1, less the own trim of the n cycles
// from that edge to t3
uint32_t vp_cal_cycle_phase(const vp_cal_cfg_t *cfg, const vp_rec_t *rec, int64_t delay_ms)
{
  int64_t trim = vp_tod_inc(cfg->trim, cfg->peer_trim, cfg->peer_trim_valid, cfg->role_master) -
                 (1ll << VP_CYCLE_SUB_W);
  uint64_t since = (uint64_t)vp_ts_diff(rec->t3, rec->t2) + (uint64_t)delay_ms +
                   (1ull << (VP_CYCLE_SUB_W - 1));
  int64_t cycles = (int64_t)since >> VP_CYCLE_SUB_W;

  return (uint32_t)((sub_of(rec->t3) - sub_of(rec->t1) - (uint64_t)rec->cf_ms -
                     (uint64_t)cycles * (uint64_t)trim) &
                    ((1u << VP_CYCLE_SUB_W) - 1));
}

int vp_cal_record(vp_cal_t *cal, const vp_cal_cfg_t *cfg, const vp_rec_t *rec, uint32_t slide,
                  vp_cal_out_t *out)
{
  int ne = (int)((cfg->median_n & 0xF) | 1);
  uint64_t drx_m = (uint64_t)rec->peer_drx + (uint64_t)rec->peer_slide * VP_UI_SUB;
  uint64_t drx_s = (uint64_t)cfg->drx + (uint64_t)slide * VP_UI_SUB;
  uint64_t delay_mm;
  int64_t fiber_mm;
  int64_t fiber_ms;
  int64_t delay_ms;
  int64_t sd;
  int64_t u;
  int64_t median;

  memset(out, 0, sizeof(*out));

  // round trip and fiber round trip, modulo 2^64
  delay_mm = (uint64_t)vp_ts_diff(rec->t4, rec->t1) - (uint64_t)vp_ts_diff(rec->t3, rec->t2) -
             (uint64_t)rec->cf_ms - (uint64_t)rec->cf_sm;
  fiber_mm = (int64_t)(delay_mm - ((uint64_t)rec->peer_dtx + drx_m + cfg->dtx + drx_s));
  out->delay_mm = (int64_t)delay_mm;
  out->raw_fiber_mm = fiber_mm;

  // median filter
  if (ne != cal->last_ne) {
    cal->count = 0;
    cal->last_ne = ne;
  }
  if (cal->count == ne) {
    __int128 distance = (__int128)fiber_mm - median_of(cal);

    if (distance < 0) {
      distance = -distance;
    }
    out->reject = distance > (__int128)cfg->outlier_bound;
  }
  history_push(cal, fiber_mm);
  if (out->reject) {
    return 0;
  }
  median = median_of(cal);

  // asymmetry and one-way delay
  fiber_ms = (int64_t)((((__int128)median * cal->ratio) + ((__int128)1 << 33)) >> 34);
  delay_ms = (int64_t)((uint64_t)rec->peer_dtx + (uint64_t)fiber_ms + drx_s);

  // offset in seconds and sub-second parts
  sd = vp_sext(rec->t2.sec - rec->t1.sec, VP_SEC_W);
  u = (int64_t)(sub_of(rec->t2) - sub_of(rec->t1) - (uint64_t)delay_ms - (uint64_t)rec->cf_ms);
  if (sd >= -1 && sd <= 1) {
    out->offset_sub = (int64_t)((uint64_t)u + (uint64_t)(sd * VP_SUB_PER_SEC));
    out->offset_sec = 0;
    out->offset_large = 0;
  } else {
    if (u < 0) {
      out->offset_sub = u + VP_SUB_PER_SEC;
      sd -= 1;
    } else if (u < VP_SUB_PER_SEC) {
      out->offset_sub = u;
    } else {
      out->offset_sub = u - VP_SUB_PER_SEC;
      sd += 1;
    }
    out->offset_sec = vp_sext((uint64_t)sd, VP_SEC_W);
    out->offset_large = 1;
  }

  out->valid = 1;
  out->fiber_mm = median;
  out->fiber_ms = fiber_ms;
  out->delay_ms = delay_ms;
  out->cycle_phase = vp_cal_cycle_phase(cfg, rec, delay_ms);
  out->t2 = rec->t2;
  out->setpoint = vp_cal_setpoint_of(delay_ms, cal->log2);

  cal->setpoint = out->setpoint;
  cal->setpoint_valid = 1;
  cal->setpoint_slide = slide;
  cal->last_peer_dtx = rec->peer_dtx;
  cal->last_fiber_ms = fiber_ms;
  return 1;
}

int vp_cal_slide(vp_cal_t *cal, const vp_cal_cfg_t *cfg, uint32_t slide)
{
  int64_t delay;

  if (!cal->setpoint_valid || slide == cal->setpoint_slide) {
    return 0;
  }
  delay = (int64_t)((uint64_t)cal->last_peer_dtx + (uint64_t)cal->last_fiber_ms + cfg->drx +
                    (uint64_t)slide * VP_UI_SUB);
  cal->setpoint = vp_cal_setpoint_of(delay, cal->log2);
  cal->setpoint_slide = slide;
  return 1;
}
