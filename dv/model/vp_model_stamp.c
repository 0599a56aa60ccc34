#include "vp_model.h"

// stamp phase of vp_dmtd

void vp_stamp_init_step(vp_stamp_t *st, int log2, uint32_t step)
{
  memset(st, 0, sizeof(*st));
  st->log2 = log2;
  st->step = step;
}

void vp_stamp_init(vp_stamp_t *st, int log2)
{
  vp_stamp_init_step(st, log2, VP_STAMP_STEP_DEFAULT(log2));
}

static uint32_t code_distance(uint32_t a, uint32_t b)
{
  a &= (1u << VP_DAC_W) - 1;
  b &= (1u << VP_DAC_W) - 1;
  return a > b ? a - b : b - a;
}

int vp_stamp_f5(const vp_stamp_t *st, uint32_t loc_last)
{
  return st->calm_count == 2 && !st->moved && code_distance(loc_last, st->c) <= st->step;
}

int32_t vp_stamp_dev(uint32_t avg, uint32_t p, int log2)
{
  uint32_t range = 16u << log2;
  uint32_t dev = (avg - 16u * p) & (range - 1);

  return dev >= range / 2 ? (int32_t)dev - (int32_t)range : (int32_t)dev;
}

int32_t vp_stamp_slope(uint32_t rx_period, uint32_t ref_period)
{
  return (int32_t)((int64_t)rx_period - (int64_t)ref_period);
}

void vp_stamp_cycle(vp_stamp_t *st, const vp_stamp_in_t *in, vp_stamp_out_t *next)
{
  int n = 1 << st->log2;
  int32_t dev = vp_stamp_dev(in->rx_avg, st->p, st->log2);
  int32_t slope = st->s < 0 ? -st->s : st->s;
  int32_t spread = dev < 0 ? -dev : dev;
  int f5 = vp_stamp_f5(st, in->loc_last);
  int moved;

  // F1 to F5 on the values of this cycle give the outputs of the next
  memset(next, 0, sizeof(*next));
  if (in->rx_avg_valid && st->usable && st->age <= (uint32_t)(3 * n) &&
      slope <= VP_STAMP_S_MAX(n) && spread <= VP_STAMP_D_MAX(n) && f5) {
    next->fine = 1;
    next->sel = st->p >> (st->log2 - 2);
    next->phase = 16 * (int32_t)st->p + dev;
    next->epoch = in->rx_avg_epoch & ((1u << VP_EPOCH_W) - 1);
  }

  // calm counter
  if (!f5) {
    st->calm_run = 0;
  } else if (st->calm_run < (uint32_t)VP_STAMP_CALM_MAX(n)) {
    st->calm_run++;
  }
  next->calm = st->calm_run == (uint32_t)VP_STAMP_CALM_MAX(n);

  // newest record
  if (st->age < (uint32_t)VP_STAMP_AGE_MAX(n)) {
    st->age++;
  }
  // a load beyond the step counts even when the code returns before the next record
  moved = st->moved || code_distance(in->loc_last, st->c) > st->step;
  st->moved = moved;
  if (in->smp_valid && in->rx_ok) {
    if (in->rx_slip || in->ref_slip) {
      st->usable = 0;
      st->calm_count = 0;
    } else {
      if (moved) {
        st->calm_count = 0;
      } else if (st->calm_count < 2) {
        st->calm_count++;
      }
      st->usable = 1;
      st->p = in->rx_phase & ((1u << st->log2) - 1);
      st->s = vp_stamp_slope(in->rx_period, in->ref_period);
      st->c = in->loc_last & ((1u << VP_DAC_W) - 1);
      st->age = 0;
      st->moved = 0;
    }
  }

  // a dmtd domain seen down or a fall of the average's valid flag wins over a sample
  if (!in->dmtd_up || (st->avg_valid_last && !in->rx_avg_valid)) {
    st->usable = 0;
    st->calm_count = 0;
  }
  st->avg_valid_last = in->rx_avg_valid;
}

// receive stamp of vp_mac

int vp_stamp_coarse(const vp_stamp_out_t *in, uint32_t link_epoch)
{
  return !in->fine || ((in->epoch ^ link_epoch) & ((1u << VP_EPOCH_W) - 1)) != 0;
}

uint32_t vp_stamp_capture_c(int coarse, uint32_t sel)
{
  return (!coarse && sel == 3) ? 112 : 96;
}

int vp_stamp_latch_cycles(int coarse, uint32_t sel)
{
  return (!coarse && sel == 3) ? 4 : 3;
}

vp_ts_t vp_rx_stamp(vp_ts_t latched, int lane, int coarse, uint32_t sel, int32_t phase, int log2)
{
  int64_t c = vp_stamp_capture_c(coarse, sel);
  int64_t mag = (c - 8 * (lane + 1)) << VP_FRAC_W;
  int64_t sub;

  if (!coarse) {
    mag -= (int64_t)phase * (1ll << (16 - log2));
  }
  sub = ((int64_t)latched.ns << VP_FRAC_W) + latched.frac - mag;

  // the second borrow, seconds modulo 2^48
  if (sub < 0) {
    sub += VP_SUB_PER_SEC;
    return vp_ts_make(latched.sec - 1, (uint32_t)(sub >> VP_FRAC_W), (uint32_t)(sub & 0xFFFF));
  }
  return vp_ts_make(latched.sec, (uint32_t)(sub >> VP_FRAC_W), (uint32_t)(sub & 0xFFFF));
}
