#include "vp_model.h"

static int64_t floor_div(int64_t a, int64_t b)
{
  int64_t q = a / b;

  if ((a % b != 0) && ((a < 0) != (b < 0))) {
    q--;
  }
  return q;
}

int64_t vp_sext(uint64_t value, int bits)
{
  uint64_t sign = 1ull << (bits - 1);
  uint64_t mask = (bits >= 64) ? ~0ull : ((1ull << bits) - 1);

  value &= mask;
  return (int64_t)((value ^ sign) - sign);
}

vp_ts_t vp_ts_make(uint64_t sec, uint32_t ns, uint32_t frac)
{
  vp_ts_t ts;

  ts.sec = sec & VP_SEC_MASK;
  ts.ns = ns;
  ts.frac = frac & 0xFFFFu;
  return ts;
}

vp_ts_t vp_ts_normalize(int64_t sec, int64_t ns, int64_t frac)
{
  int64_t carry;

  // fraction into nanoseconds
  carry = floor_div(frac, 1 << VP_FRAC_W);
  frac -= carry << VP_FRAC_W;
  ns += carry;

  // nanoseconds into seconds
  carry = floor_div(ns, VP_NS_PER_SEC);
  ns -= carry * VP_NS_PER_SEC;
  sec += carry;

  return vp_ts_make((uint64_t)sec, (uint32_t)ns, (uint32_t)frac);
}

vp_ts_t vp_ts_add_step(vp_ts_t ts, int64_t step_sec, int64_t step_sub)
{
  int64_t sub = ((int64_t)ts.ns << VP_FRAC_W) + ts.frac + step_sub;
  int64_t carry = floor_div(sub, VP_SUB_PER_SEC);

  sub -= carry * VP_SUB_PER_SEC;
  return vp_ts_make(ts.sec + (uint64_t)step_sec + (uint64_t)carry,
                    (uint32_t)(sub >> VP_FRAC_W), (uint32_t)(sub & 0xFFFF));
}

vp_ts_t vp_ts_add_sub(vp_ts_t ts, int64_t sub)
{
  int64_t sec = sub / VP_SUB_PER_SEC;

  return vp_ts_add_step(ts, sec, sub - sec * VP_SUB_PER_SEC);
}

int64_t vp_ts_diff(vp_ts_t a, vp_ts_t b)
{
  // 10^9 * 2^16 * 2^48 is a multiple of 2^64, so the 48-bit seconds
  // difference needs no sign extension to give the right 64-bit result
  uint64_t sec = (a.sec - b.sec) & VP_SEC_MASK;
  uint64_t sub = ((uint64_t)a.ns << VP_FRAC_W) + a.frac;
  uint64_t sub_b = ((uint64_t)b.ns << VP_FRAC_W) + b.frac;

  return (int64_t)(sec * (uint64_t)VP_SUB_PER_SEC + sub - sub_b);
}

void vp_ts_xdiff(vp_ts_t a, vp_ts_t b, int64_t *sec, int64_t *sub)
{
  *sec = vp_sext(a.sec - b.sec, VP_SEC_W);
  *sub = (((int64_t)a.ns << VP_FRAC_W) + a.frac) -
         (((int64_t)b.ns << VP_FRAC_W) + b.frac);
}

int vp_ts_join(int64_t sec, int64_t sub, int64_t *joined)
{
  if (sec < -1 || sec > 1) {
    return 0;
  }
  *joined = sec * VP_SUB_PER_SEC + sub;
  return 1;
}

int vp_ts_compare(vp_ts_t a, vp_ts_t b)
{
  if (a.sec != b.sec) {
    return a.sec < b.sec ? -1 : 1;
  }
  if (a.ns != b.ns) {
    return a.ns < b.ns ? -1 : 1;
  }
  if (a.frac != b.frac) {
    return a.frac < b.frac ? -1 : 1;
  }
  return 0;
}

void vp_ts_pack(vp_ts_t ts, uint32_t words[3])
{
  // {sec[47:0], ns[29:0], frac[15:0]} as 32-bit words, lowest first
  uint64_t low = ((uint64_t)ts.ns << VP_FRAC_W) | ts.frac;
  uint64_t high = ts.sec;

  words[0] = (uint32_t)low;
  words[1] = (uint32_t)(low >> 32) | (uint32_t)(high << 14);
  words[2] = (uint32_t)(high >> 18);
}

vp_ts_t vp_ts_unpack(const uint32_t words[3])
{
  uint64_t low = words[0] | ((uint64_t)(words[1] & 0x3FFF) << 32);
  uint64_t sec = (words[1] >> 14) | ((uint64_t)words[2] << 18);

  return vp_ts_make(sec, (uint32_t)(low >> VP_FRAC_W),
                    (uint32_t)(low & 0xFFFF));
}

// time of day

#define TRIM_LIMIT (1ll << 19)

int64_t vp_tod_inc(int32_t trim, int32_t peer_trim, int peer_valid, int role_master)
{
  int64_t sum = trim;

  if (!role_master && peer_valid) {
    sum += peer_trim;
  }
  if (sum > TRIM_LIMIT - 1) {
    sum = TRIM_LIMIT - 1;
  } else if (sum < -TRIM_LIMIT) {
    sum = -TRIM_LIMIT;
  }
  return (1ll << VP_CYCLE_SUB_W) + sum;
}

vp_ts_t vp_tod_advance(vp_ts_t ts, int64_t inc) { return vp_ts_add_step(ts, 0, inc); }

int64_t vp_tod_clamp_sub(int64_t sub)
{
  if (sub > VP_SUB_PER_SEC - 1) {
    return VP_SUB_PER_SEC - 1;
  }
  if (sub < -(VP_SUB_PER_SEC - 1)) {
    return -(VP_SUB_PER_SEC - 1);
  }
  return sub;
}

vp_ts_t vp_tod_step(vp_ts_t ts, int64_t inc, int64_t step_sec, int64_t step_sub)
{
  vp_ts_t next = vp_tod_advance(ts, inc);

  int64_t sub = vp_tod_clamp_sub(vp_sext((uint64_t)step_sub, VP_SUB_W));

  return vp_ts_add_step(next, vp_sext((uint64_t)step_sec, VP_SEC_W), sub);
}

vp_ts_t vp_tod_set(uint64_t sec, uint32_t ns)
{
  ns &= (1u << VP_NS_W) - 1;
  if (ns >= VP_NS_PER_SEC) {
    ns -= (uint32_t)VP_NS_PER_SEC;
    sec++;
  }
  return vp_ts_make(sec, ns, 0);
}

vp_ts_t vp_tod_ext_stamp(vp_ts_t capture)
{
  return vp_ts_add_step(capture, 0, -(32ll << VP_FRAC_W));
}

// pps due instants

void vp_pps_init(vp_pps_t *pps)
{
  memset(pps, 0, sizeof(*pps));
  pps->next_sec = 1;
}

static int pps_period_ok(const vp_pps_t *pps)
{
  return pps->period_en && pps->period != 0 && pps->period < VP_NS_PER_SEC;
}

int vp_pps_check(vp_pps_t *pps, vp_ts_t ts, int period_en, uint32_t period)
{
  // a whole second drops any period instant still pending
  if (ts.sec >= pps->next_sec) {
    pps->second = pps->next_sec;
    pps->next_sec++;
    pps->period_en = period_en;
    pps->period = period & ((1u << VP_NS_W) - 1);
    pps->due_valid = pps_period_ok(pps);
    pps->due_ns = pps->period;
    return 1;
  }
  if (!pps->due_valid) {
    return 0;
  }
  if (ts.sec < pps->second || (ts.sec == pps->second && ts.ns < pps->due_ns)) {
    return 0;
  }
  pps->due_ns += pps->period;
  pps->due_valid = pps->due_ns < VP_NS_PER_SEC;
  return 1;
}

void vp_pps_stepped(vp_pps_t *pps, vp_ts_t ts)
{
  pps->due_valid = 0;
  pps->next_sec = ts.sec + 1;
}
