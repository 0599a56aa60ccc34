#include "vp_model.h"

#define INTEG_MAX ((1ll << (VP_INTEG_W - 1)) - 1)
#define INTEG_MIN (-(1ll << (VP_INTEG_W - 1)))
#define CYCLE_SUB (1ll << VP_CYCLE_SUB_W)

static int64_t sat40(__int128 value)
{
  if (value > INTEG_MAX) {
    return INTEG_MAX;
  }
  if (value < INTEG_MIN) {
    return INTEG_MIN;
  }
  return (int64_t)value;
}

static int64_t abs64(int64_t value) { return value < 0 ? -value : value; }

static int32_t wrap_bits(int64_t value, int bits)
{
  return (int32_t)vp_sext((uint64_t)value, bits);
}

int64_t vp_servo_gain(int32_t error, uint32_t gain)
{
  uint32_t mant = gain & 0xFFFFu;
  int shift = (int)((gain >> 16) & 0x3F);
  __int128 product = (__int128)error * mant;
  __int128 scaled;

  if (shift <= 16) {
    scaled = product * ((__int128)1 << (16 - shift));
  } else {
    scaled = (product + ((__int128)1 << (shift - 17))) >> (shift - 16);
  }
  return sat40(scaled);
}

uint16_t vp_servo_loop(int64_t *integ, int32_t error, uint32_t kp, uint32_t ki,
                       uint16_t nominal, int lim_hi, int lim_lo)
{
  int64_t prop = vp_servo_gain(error, kp);
  int64_t term = vp_servo_gain(error, ki);
  int64_t code;

  // anti-windup
  if ((term > 0 && lim_hi) || (term < 0 && lim_lo)) {
    term = 0;
  }
  *integ = sat40((__int128)*integ + term);

  code = (int64_t)nominal + ((prop + *integ + (1ll << 15)) >> 16);
  if (code < 0) {
    code = 0;
  }
  if (code > 0xFFFF) {
    code = 0xFFFF;
  }
  return (uint16_t)code;
}

void vp_servo_step_of(int64_t offset_sec, int64_t offset_sub, int large,
                      uint32_t cycle_phase, vp_step_t *step)
{
  int64_t diff = wrap_bits(cycle_phase, VP_CYCLE_SUB_W);
  __int128 cycles = ((__int128)offset_sub - diff + (CYCLE_SUB >> 1)) >> VP_CYCLE_SUB_W;
  __int128 sub = -(cycles * CYCLE_SUB + diff);
  int64_t sec = large ? -offset_sec : 0;

  // keep the sub-second part below one second
  if (sub >= VP_SUB_PER_SEC) {
    sub -= VP_SUB_PER_SEC;
    sec += 1;
  } else if (sub <= -VP_SUB_PER_SEC) {
    sub += VP_SUB_PER_SEC;
    sec -= 1;
  }

  step->cycles = (int64_t)cycles;
  step->sec = vp_sext((uint64_t)sec, VP_SEC_W);
  step->sub = (int64_t)sub;
  step->zero = (step->sec == 0 && step->sub == 0);
}

static int step_magnitude_at_least(const vp_step_t *step, uint32_t threshold)
{
  if (step->sec != 0) {
    return 1;
  }
  return abs64(step->sub) >= (int64_t)threshold;
}

void vp_servo_init(vp_servo_t *srv, int log2, int master_en, int extref_en)
{
  memset(srv, 0, sizeof(*srv));
  srv->log2 = log2;
  srv->master_en = master_en;
  srv->extref_en = extref_en;
  srv->hlp_state = VP_HLP_OFF;
  srv->state = VP_SRV_IDLE;
}

static void set_hlp_state(vp_servo_t *srv, int state, uint32_t *evt)
{
  if (srv->hlp_state == VP_HLP_LOCKED && state != VP_HLP_LOCKED) {
    *evt |= 1u << VP_SRV_EVT_HLP_UNLOCK;
  }
  if (state != srv->hlp_state) {
    srv->hlp_count = 0;
  }
  srv->hlp_state = state;
}

static void set_locked(vp_servo_t *srv, int locked, uint32_t *evt)
{
  if (locked && !srv->locked) {
    *evt |= 1u << VP_SRV_EVT_LOCK;
  }
  if (!locked && srv->locked) {
    *evt |= 1u << VP_SRV_EVT_UNLOCK;
  }
  srv->locked = locked;
  srv->lock_count = 0;
}

static void set_state(vp_servo_t *srv, int state, uint32_t *evt)
{
  if (state != srv->state) {
    srv->count = 0;
    if (state == VP_SRV_HOLDOVER) {
      *evt |= 1u << VP_SRV_EVT_HOLDOVER;
    }
    if (state != VP_SRV_TRACK && state != VP_SRV_RELOCK) {
      set_locked(srv, 0, evt);
      srv->slip_count = 0;
      srv->slip_window = 0;
      srv->ask_count = 0;
    }
  }
  srv->state = state;
}

void vp_servo_force(vp_servo_t *srv, const vp_servo_cfg_t *cfg, int dmtd_up,
                    int restart, uint32_t *evt)
{
  if (!cfg->enable || restart || !dmtd_up) {
    set_hlp_state(srv, VP_HLP_OFF, evt);
  }
  if (!cfg->enable || restart) {
    set_state(srv, VP_SRV_IDLE, evt);
    srv->step_pending = 0;
  }
}

void vp_servo_step_ack(vp_servo_t *srv)
{
  if (!srv->step_pending) {
    return;
  }
  srv->step_pending = 0;
  srv->ask_count = 0;
  if (srv->state == VP_SRV_STEP) {
    srv->state = VP_SRV_TRACK;
    srv->count = 0;
  }
}

// counts consecutive qualifying updates and reports when the run is long
// enough; any other counted update restarts the run
static int run_done(int *count, int qualifies, uint32_t length)
{
  if (!qualifies) {
    *count = 0;
    return 0;
  }
  if ((uint32_t)*count < 0xFFFFFFFFu) {
    (*count)++;
  }
  return (uint32_t)*count >= length;
}

static void lock_detect(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                        int32_t error, uint32_t *evt)
{
  int inside = abs64(error) <= cfg->lock_threshold;

  if (inside != srv->locked) {
    srv->lock_count++;
    if ((uint32_t)srv->lock_count >= cfg->lock_count) {
      set_locked(srv, inside, evt);
    }
  } else {
    srv->lock_count = 0;
  }
}

static void helper_update(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                          const vp_servo_in_t *in, vp_servo_out_t *out,
                          uint32_t *evt)
{
  int64_t n = 1ll << srv->log2;
  int32_t error;
  uint16_t code;

  switch (srv->hlp_state) {
    case VP_HLP_OFF:
      srv->i_hlp = ((int64_t)in->hlp_last - cfg->hlp_nominal) * 65536;
      if (cfg->enable && in->dmtd_up) {
        set_hlp_state(srv, VP_HLP_FREQ, evt);
      }
      return;

    case VP_HLP_FREQ:
      error = (int32_t)(n - (int64_t)in->ref_period);
      code = vp_servo_loop(&srv->i_hlp, error, cfg->freq_kp, cfg->freq_ki,
                           cfg->hlp_nominal, in->hlp_lim_hi, in->hlp_lim_lo);
      out->hlp_req = 1;
      out->hlp_code = code;
      if (run_done(&srv->hlp_count, abs64(error) <= cfg->freq_tol, VP_FREQ_HOLD)) {
        srv->i_hlp = ((int64_t)code - cfg->hlp_nominal) * 65536;
        set_hlp_state(srv, VP_HLP_PHASE, evt);
      }
      return;

    default:
      break;
  }

  // phase and locked
  error = wrap_bits((int64_t)cfg->hlp_setpoint - (int64_t)in->ref_tag, srv->log2);
  code = vp_servo_loop(&srv->i_hlp, error, cfg->hlp_kp, cfg->hlp_ki,
                       cfg->hlp_nominal, in->hlp_lim_hi, in->hlp_lim_lo);
  out->hlp_req = 1;
  out->hlp_code = code;

  if (srv->hlp_state == VP_HLP_PHASE) {
    if (run_done(&srv->hlp_count, abs64(error) <= cfg->lock_threshold, cfg->lock_count)) {
      set_hlp_state(srv, VP_HLP_LOCKED, evt);
    }
  } else if (abs64(error) >= n / 4) {
    set_hlp_state(srv, VP_HLP_FREQ, evt);
  } else if (run_done(&srv->hlp_count, abs64(error) > cfg->lock_threshold, cfg->lock_count)) {
    set_hlp_state(srv, VP_HLP_PHASE, evt);
  }
}

static void request_local(vp_servo_t *srv, vp_servo_out_t *out, uint16_t code)
{
  out->loc_req = 1;
  out->loc_code = code;
  srv->loc_request = code;
}

static int32_t main_phase_error(const vp_servo_t *srv, const vp_servo_in_t *in)
{
  return wrap_bits((int64_t)in->setpoint - (int64_t)in->rx_phase, srv->log2);
}

static int32_t ext_phase_error(const vp_servo_t *srv, const vp_servo_in_t *in)
{
  return wrap_bits(-(int64_t)in->ext_phase, srv->log2 - 2);
}

static int32_t ext_freq_error(const vp_servo_in_t *in)
{
  int64_t scaled = (25 * (int64_t)in->ref_period - 4 * (int64_t)in->ext_period) * 41;

  return (int32_t)(scaled >> 10);
}

// phase loop with lock detection; returns 1 when the loop ran
static int phase_loop(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                      const vp_servo_in_t *in, vp_servo_out_t *out, int ext,
                      int32_t *error)
{
  if (ext ? !in->ext_ok : !in->rx_ok) {
    return 0;
  }
  *error = ext ? ext_phase_error(srv, in) : main_phase_error(srv, in);
  request_local(srv, out,
                vp_servo_loop(&srv->i_loc, *error, cfg->phase_kp, cfg->phase_ki,
                              cfg->loc_nominal, in->loc_lim_hi, in->loc_lim_lo));
  srv->phase_err = *error;
  out->phase_ran = 1;
  return 1;
}

static void step_rule(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                      const vp_servo_in_t *in, vp_servo_out_t *out)
{
  vp_step_t step;
  int asks;

  if (!in->cal_valid || srv->step_pending) {
    return;
  }
  vp_servo_step_of(in->offset_sec, in->offset_sub, in->offset_large,
                   in->cycle_phase, &step);
  asks = !step.zero &&
         (step.cycles == 0 || step_magnitude_at_least(&step, cfg->step_threshold));
  if (!asks) {
    srv->ask_count = 0;
    return;
  }
  srv->ask_count++;
  if ((uint32_t)srv->ask_count >= cfg->step_count) {
    srv->step_pending = 1;
    out->step_req = 1;
    out->step_sec = step.sec;
    out->step_sub = step.sub;
  }
}

static void slip_check(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                       const vp_servo_in_t *in, uint32_t *evt, uint32_t *causes)
{
  int slip = in->rx_slip || in->ref_slip;

  // the window opens at the first slip and closes after SLIP.window updates
  if (srv->slip_count > 0) {
    srv->slip_window++;
    if ((uint32_t)srv->slip_window >= cfg->slip_window) {
      srv->slip_count = 0;
      srv->slip_window = 0;
    }
  }
  if (!slip) {
    return;
  }
  *evt |= 1u << VP_SRV_EVT_SLIP;
  if (srv->slip_count == 0) {
    srv->slip_window = 0;
  }
  srv->slip_count++;
  if ((uint32_t)srv->slip_count >= cfg->slip_burst) {
    *causes |= 1u << VP_HOLD_SLIP;
  }
}

static void enter_holdover(vp_servo_t *srv, const vp_servo_in_t *in,
                           uint32_t causes, uint32_t *evt)
{
  if ((causes & (1u << VP_HOLD_LINK)) && !(srv->hold_mask & (1u << VP_HOLD_LINK))) {
    srv->hold_epoch = in->link_epoch;
  }
  srv->hold_mask |= causes;
  set_state(srv, VP_SRV_HOLDOVER, evt);
}

static uint32_t slave_causes(const vp_servo_in_t *in, int hlp_locked)
{
  uint32_t causes = 0;

  if (!in->link_up) {
    causes |= 1u << VP_HOLD_LINK;
  }
  if (!in->master_valid) {
    causes |= 1u << VP_HOLD_MASTER;
  }
  if (!hlp_locked) {
    causes |= 1u << VP_HOLD_HELPER;
  }
  return causes;
}

static void slave_update(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                         const vp_servo_in_t *in, vp_servo_out_t *out,
                         int hlp_locked, uint32_t *evt)
{
  int32_t error = 0;
  int abort = !hlp_locked || !in->link_up || !in->master_valid;
  uint32_t causes;
  vp_step_t step;

  switch (srv->state) {
    case VP_SRV_WAIT_HELPER:
      if (!abort && in->rx_ok) {
        set_state(srv, VP_SRV_FREQ, evt);
      }
      break;

    case VP_SRV_FREQ:
      if (in->rx_ok) {
        error = (int32_t)((int64_t)in->ref_period - (int64_t)in->rx_period);
        request_local(srv, out,
                      vp_servo_loop(&srv->i_loc, error, cfg->freq_kp, cfg->freq_ki,
                                    cfg->loc_nominal, in->loc_lim_hi, in->loc_lim_lo));
        if (run_done(&srv->count, abs64(error) <= cfg->freq_tol && in->setpoint_valid,
                     VP_FREQ_HOLD) &&
            !abort) {
          srv->i_loc = ((int64_t)srv->loc_request - cfg->loc_nominal) * 65536;
          set_state(srv, VP_SRV_SETTLE, evt);
        }
      }
      if (abort) {
        set_state(srv, VP_SRV_WAIT_HELPER, evt);
      }
      break;

    case VP_SRV_SETTLE:
      if (phase_loop(srv, cfg, in, out, 0, &error) &&
          run_done(&srv->count, abs64(error) <= cfg->lock_threshold, cfg->settle_count) &&
          !abort) {
        srv->settle_time = in->tod;
        set_state(srv, VP_SRV_STEP, evt);
      }
      if (abort) {
        set_state(srv, VP_SRV_WAIT_HELPER, evt);
      }
      break;

    case VP_SRV_STEP:
      phase_loop(srv, cfg, in, out, 0, &error);
      if (abort) {
        srv->step_pending = 0;
        set_state(srv, VP_SRV_WAIT_HELPER, evt);
        break;
      }
      if (srv->step_pending || !in->cal_valid) {
        break;
      }
      if (in->cal_t2.sec < srv->settle_time.sec ||
          (in->cal_t2.sec == srv->settle_time.sec &&
           in->cal_t2.ns <= srv->settle_time.ns)) {
        break;
      }
      vp_servo_step_of(in->offset_sec, in->offset_sub, in->offset_large,
                       in->cycle_phase, &step);
      if (step.zero) {
        set_state(srv, VP_SRV_TRACK, evt);
      } else {
        srv->step_pending = 1;
        out->step_req = 1;
        out->step_sec = step.sec;
        out->step_sub = step.sub;
      }
      break;

    case VP_SRV_TRACK:
    case VP_SRV_RELOCK:
      if (phase_loop(srv, cfg, in, out, 0, &error)) {
        lock_detect(srv, cfg, error, evt);
      }
      step_rule(srv, cfg, in, out);
      causes = slave_causes(in, hlp_locked);
      slip_check(srv, cfg, in, evt, &causes);
      if (causes) {
        enter_holdover(srv, in, causes, evt);
      } else if (srv->state == VP_SRV_RELOCK && srv->locked) {
        set_state(srv, VP_SRV_TRACK, evt);
      }
      break;

    case VP_SRV_HOLDOVER:
      request_local(srv, out, in->hold_avg);
      srv->i_loc = ((int64_t)in->hold_avg - cfg->loc_nominal) * 65536;
      causes = slave_causes(in, hlp_locked);
      if (causes) {
        enter_holdover(srv, in, causes, evt);
      } else if (in->rx_avg_valid && in->rx_ok &&
                 (!(srv->hold_mask & (1u << VP_HOLD_LINK)) ||
                  in->link_epoch != srv->hold_epoch)) {
        srv->hold_mask = 0;
        set_state(srv, VP_SRV_RELOCK, evt);
      }
      break;

    default:
      break;
  }
}

static void master_update(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                          const vp_servo_in_t *in, vp_servo_out_t *out,
                          int hlp_locked, uint32_t *evt)
{
  int32_t error = 0;
  int ext_lost;

  // ext loss is counted in every state that follows the external reference
  if (srv->state >= VP_SRV_EXT_FREQ || srv->state == VP_SRV_TRACK) {
    srv->ext_missing = in->ext_ok ? 0 : srv->ext_missing + 1;
  }
  ext_lost = srv->ext_missing >= VP_EXT_LOST_BEATS;

  switch (srv->state) {
    case VP_SRV_WAIT_HELPER:
      // the one request of FREE goes out with the update that enters it
      if (hlp_locked) {
        srv->ext_missing = 0;
        if (cfg->extref && srv->extref_en) {
          set_state(srv, VP_SRV_EXT_FREQ, evt);
        } else {
          set_state(srv, VP_SRV_FREE, evt);
          request_local(srv, out, cfg->loc_nominal);
        }
      }
      break;

    case VP_SRV_FREE:
      break;

    case VP_SRV_EXT_FREQ:
      if (in->ext_ok) {
        error = ext_freq_error(in);
        request_local(srv, out,
                      vp_servo_loop(&srv->i_loc, error, cfg->freq_kp, cfg->freq_ki,
                                    cfg->loc_nominal, in->loc_lim_hi, in->loc_lim_lo));
        if (run_done(&srv->count, abs64(error) <= cfg->freq_tol, VP_FREQ_HOLD)) {
          srv->i_loc = ((int64_t)srv->loc_request - cfg->loc_nominal) * 65536;
          set_state(srv, VP_SRV_EXT_SETTLE, evt);
        }
      }
      break;

    case VP_SRV_EXT_SETTLE:
      if (phase_loop(srv, cfg, in, out, 1, &error) &&
          run_done(&srv->count, abs64(error) <= cfg->lock_threshold, cfg->settle_count)) {
        set_state(srv, VP_SRV_EXT_STEP, evt);
      }
      break;

    case VP_SRV_EXT_STEP:
      phase_loop(srv, cfg, in, out, 1, &error);
      break;

    case VP_SRV_TRACK:
      if (phase_loop(srv, cfg, in, out, 1, &error)) {
        lock_detect(srv, cfg, error, evt);
      }
      break;

    case VP_SRV_HOLDOVER:
      request_local(srv, out, in->hold_avg);
      srv->i_loc = ((int64_t)in->hold_avg - cfg->loc_nominal) * 65536;
      if (run_done(&srv->count, in->ext_ok, VP_FREQ_HOLD)) {
        set_state(srv, VP_SRV_EXT_FREQ, evt);
      }
      return;

    default:
      break;
  }

  if (ext_lost && srv->state != VP_SRV_HOLDOVER &&
      (srv->state >= VP_SRV_EXT_FREQ || srv->state == VP_SRV_TRACK)) {
    *evt |= 1u << VP_SRV_EVT_EXT_LOST;
    srv->ext_missing = 0;
    set_state(srv, VP_SRV_HOLDOVER, evt);
  }
}

void vp_servo_update(vp_servo_t *srv, const vp_servo_cfg_t *cfg,
                     const vp_servo_in_t *in, vp_servo_out_t *out)
{
  int hlp_locked = srv->hlp_state == VP_HLP_LOCKED;
  int master = srv->master_en && cfg->role_master;
  uint32_t evt = 0;

  memset(out, 0, sizeof(*out));

  helper_update(srv, cfg, in, out, &evt);

  if (srv->state == VP_SRV_IDLE) {
    srv->i_loc = ((int64_t)in->loc_last - cfg->loc_nominal) * 65536;
    if (cfg->enable) {
      set_state(srv, VP_SRV_WAIT_HELPER, &evt);
    }
  } else if (master) {
    master_update(srv, cfg, in, out, hlp_locked, &evt);
  } else {
    slave_update(srv, cfg, in, out, hlp_locked, &evt);
  }

  out->evt = evt;
  out->state = srv->state;
  out->hlp_state = srv->hlp_state;
  out->locked = srv->locked;
  out->hlp_locked = srv->hlp_state == VP_HLP_LOCKED;
  out->track = srv->state == VP_SRV_TRACK && srv->locked;
  out->holdover = srv->state == VP_SRV_HOLDOVER;
  out->phase_err = srv->phase_err;
}
