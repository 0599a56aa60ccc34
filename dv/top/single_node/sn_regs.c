#include "svdpi.h"
#include "vp_regs.h"
#include "vp_regs_list.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  unsigned addr;
  int access;
  unsigned bits;
  int has_reset;
  unsigned reset;
} sn_reg_t;

#define SN_RESET(n) {VP_REG_##n, VP_##n##_ACCESS, VP_##n##_BITS, 1, VP_##n##_RESET},
#define SN_LIVE(n) {VP_REG_##n, VP_##n##_ACCESS, VP_##n##_BITS, 0, 0u},

static const sn_reg_t regs[] = {VP_REGS_LIST(SN_RESET, SN_LIVE)};

int sn_reg_count(void) { return (int)(sizeof(regs) / sizeof(regs[0])); }

void sn_reg_info(int index, int *addr, int *access, int *bits, int *has_reset, int *reset)
{
  const sn_reg_t *reg = &regs[(unsigned)index % (sizeof(regs) / sizeof(regs[0]))];

  *addr = (int)reg->addr;
  *access = reg->access;
  *bits = (int)reg->bits;
  *has_reset = reg->has_reset;
  *reset = (int)reg->reset;
}

int sn_counter_base(void) { return (int)VP_REG_COUNTER_BASE; }

int sn_counter_num(void) { return VP_CNT_NUM; }

#ifdef __cplusplus
}
#endif
