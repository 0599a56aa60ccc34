#include "vp_model.h"

// kept apart from vp_model_dpi.c so that benches without the stamp model still link
#ifdef VERILATOR

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define VPM_STAMP_INSTANCES 4

static vp_stamp_t stamp_instances[VPM_STAMP_INSTANCES];

static vp_stamp_t *stamp_instance(int id)
{
  return &stamp_instances[(unsigned)id % VPM_STAMP_INSTANCES];
}

static vp_ts_t ts_in(const svBitVecVal *bits)
{
  uint32_t words[3] = {bits[0], bits[1], bits[2] & 0x3FFFFFFFu};

  return vp_ts_unpack(words);
}

static void ts_out(vp_ts_t ts, svBitVecVal *bits)
{
  uint32_t words[3];

  vp_ts_pack(ts, words);
  bits[0] = words[0];
  bits[1] = words[1];
  bits[2] = words[2];
}

// receive stamp phase and receive stamp

void vpm_stamp_init(int id, int log2) { vp_stamp_init(stamp_instance(id), log2); }

void vpm_stamp_init_step(int id, int log2, int step)
{
  vp_stamp_init_step(stamp_instance(id), log2, (uint32_t)step);
}

void vpm_stamp_cycle(int id, int smp_valid, int rx_ok, int rx_phase, int rx_period,
                     int ref_period, int rx_slip, int ref_slip, int rx_avg, int rx_avg_valid,
                     int rx_avg_epoch, int dmtd_up, int loc_last, int *fine, int *sel,
                     int *phase, int *epoch, int *calm)
{
  vp_stamp_in_t in;
  vp_stamp_out_t out;

  in.smp_valid = smp_valid;
  in.rx_ok = rx_ok;
  in.rx_phase = (uint32_t)rx_phase;
  in.rx_period = (uint32_t)rx_period;
  in.ref_period = (uint32_t)ref_period;
  in.rx_slip = rx_slip;
  in.ref_slip = ref_slip;
  in.rx_avg = (uint32_t)rx_avg;
  in.rx_avg_valid = rx_avg_valid;
  in.rx_avg_epoch = (uint32_t)rx_avg_epoch;
  in.dmtd_up = dmtd_up;
  in.loc_last = (uint32_t)loc_last;
  vp_stamp_cycle(stamp_instance(id), &in, &out);
  *fine = out.fine;
  *sel = (int)out.sel;
  *phase = out.phase;
  *epoch = (int)out.epoch;
  *calm = out.calm;
}

// the newest record as it stands in the current cycle
int vpm_stamp_record(int id, int *age, int *p, int *slope, int *code, int *calm_count)
{
  const vp_stamp_t *st = stamp_instance(id);

  *age = (int)st->age;
  *p = (int)st->p;
  *slope = st->s;
  *code = (int)st->c;
  *calm_count = st->calm_count;
  return st->usable;
}

int vpm_stamp_f5(int id, int loc_last) { return vp_stamp_f5(stamp_instance(id), (uint32_t)loc_last); }

int vpm_stamp_coarse(int fine, int epoch, int link_epoch)
{
  vp_stamp_out_t in;

  memset(&in, 0, sizeof(in));
  in.fine = fine;
  in.epoch = (uint32_t)epoch;
  return vp_stamp_coarse(&in, (uint32_t)link_epoch);
}

void vpm_rx_stamp(const svBitVecVal *latched, int lane, int coarse, int sel, int phase, int log2,
                  svBitVecVal *stamp)
{
  ts_out(vp_rx_stamp(ts_in(latched), lane, coarse, (uint32_t)sel, phase, log2), stamp);
}

#ifdef __cplusplus
}
#endif

#endif
