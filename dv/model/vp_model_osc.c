#include "vp_model.h"

void vp_osc_reset(vp_osc_t *osc, uint16_t loc_nominal, uint16_t hlp_nominal)
{
  memset(osc, 0, sizeof(*osc));
  osc->dac[VP_DAC_LOC].last = loc_nominal;
  osc->dac[VP_DAC_HLP].last = hlp_nominal;
  osc->avg = (uint32_t)loc_nominal << 16;
  osc->seed = 1;
}

void vp_osc_track(vp_osc_t *osc, int track)
{
  if (!track) {
    osc->seed = 1;
  }
}

uint16_t vp_osc_limit(uint16_t request, uint16_t last, uint16_t min,
                      uint16_t max, uint16_t slew, int *lim_hi, int *lim_lo)
{
  int32_t code = request;
  int32_t step;

  // clamp, with MAX winning over a MIN above it
  if (code < min) {
    code = min;
  }
  if (code > max) {
    code = max;
  }

  // slew against the last loaded code
  step = code - (int32_t)last;
  if (step > slew) {
    step = slew;
  }
  if (step < -(int32_t)slew) {
    step = -(int32_t)slew;
  }
  code = (int32_t)last + step;

  *lim_hi = request > code;
  *lim_lo = request < code;
  return (uint16_t)code;
}

uint16_t vp_osc_load(vp_osc_t *osc, const vp_osc_cfg_t *cfg, int dac,
                     uint16_t request, int track)
{
  vp_osc_dac_t *state = &osc->dac[dac];
  uint16_t code = vp_osc_limit(request, state->last, cfg->min[dac],
                               cfg->max[dac], cfg->slew[dac], &state->lim_hi,
                               &state->lim_lo);

  state->last = code;
  state->loads++;

  // holdover average, 16 fraction bits, seeded by the first load of a track
  vp_osc_track(osc, track);
  if (dac == VP_DAC_LOC && track) {
    int64_t target = (int64_t)code << 16;
    int64_t delta = target - (int64_t)osc->avg;

    if (osc->seed) {
      osc->avg = (uint32_t)target;
      osc->seed = 0;
    } else {
      osc->avg = (uint32_t)((int64_t)osc->avg + (delta >> cfg->hold_tau));
    }
  }
  return code;
}

uint16_t vp_osc_hold_avg(const vp_osc_t *osc)
{
  return (uint16_t)(((uint64_t)osc->avg + 0x8000u) >> 16);
}
