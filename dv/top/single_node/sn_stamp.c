#include "svdpi.h"
#include "vp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

// the stamp phase model with the bench's own VP_STAMP_STEP, which the
// model's DPI layer fixes at the default
static vp_stamp_t stamp;

void sn_stamp_init(int log2, int step) { vp_stamp_init_step(&stamp, log2, (uint32_t)step); }

void sn_stamp_cycle(int smp_valid, int rx_ok, int rx_phase, int rx_period, int ref_period,
                    int rx_slip, int ref_slip, int rx_avg, int rx_avg_valid, int rx_avg_epoch,
                    int dmtd_up, int loc_last, int *fine, int *calm)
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
  vp_stamp_cycle(&stamp, &in, &out);
  *fine = out.fine;
  *calm = out.calm;
}

#ifdef __cplusplus
}
#endif
