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
