#include "imb_regs.h"

#define FIELD_IS(mask, shift, width) ((mask) == ((1ull << (width)) - 1u) << (shift))

/* OSD statistics */
_Static_assert(IMB_REG_STAT_OSD_RUNS == 0x08Cu, "STAT_OSD_RUNS");
_Static_assert(IMB_REG_STAT_OSD_SOLVED == 0x090u, "STAT_OSD_SOLVED");
_Static_assert(IMB_REG_STAT_OSD_ACCEPTS == 0x094u, "STAT_OSD_ACCEPTS");
_Static_assert(IMB_REG_OSD_CONF_HIST(0) == 0x400u && IMB_REG_OSD_CONF_HIST(15) == 0x43Cu, "OSD_CONF_HIST");
_Static_assert(IMB_REG_OSD_COST_HIST(0) == 0x440u && IMB_REG_OSD_COST_HIST(15) == 0x47Cu, "OSD_COST_HIST");
_Static_assert(IMB_OSD_CONF_BIN_SHIFT == 3u && IMB_OSD_COST_BIN_SHIFT == 4u && IMB_HIST_BINS == 16u, "OSD bins");

/* CFG_OSD */
_Static_assert(IMB_REG_CFG_OSD == 0x11Cu, "CFG_OSD");
_Static_assert(IMB_OSD_ENABLE_SHIFT == 0u && FIELD_IS(IMB_OSD_ENABLE_MASK, IMB_OSD_ENABLE_SHIFT, 1), "enable");
_Static_assert(IMB_OSD_ACCEPT_SHIFT == 1u && FIELD_IS(IMB_OSD_ACCEPT_MASK, IMB_OSD_ACCEPT_SHIFT, 1), "accept");
_Static_assert(IMB_OSD_K_SHIFT == 8u && FIELD_IS(IMB_OSD_K_MASK, IMB_OSD_K_SHIFT, 6), "K");
_Static_assert(IMB_OSD_ORDER_SHIFT == 16u && FIELD_IS(IMB_OSD_ORDER_MASK, IMB_OSD_ORDER_SHIFT, 3), "order");
_Static_assert(IMB_OSD_ORDER_MAX == 4u && IMB_OSD_ORDER_RESET == 4u, "order limit and reset");

/* CFG_OSD reset per build, K the smaller of 32 and K_MAX */
#define K_RESET_OF(k_max) ((k_max) < 32u ? (k_max) : 32u)
#define OSD_RESET_OF(k) ((k) << IMB_OSD_K_SHIFT | IMB_OSD_ORDER_RESET << IMB_OSD_ORDER_SHIFT)

_Static_assert(IMB_OSD_K_MAX_FULL == 32u && IMB_OSD_K_MAX_LAYOUT == 16u && IMB_OSD_K_MAX_REDUCED == 6u, "K_MAX");
_Static_assert(IMB_OSD_K_RESET_FULL == K_RESET_OF(IMB_OSD_K_MAX_FULL), "K reset, full");
_Static_assert(IMB_OSD_K_RESET_LAYOUT == K_RESET_OF(IMB_OSD_K_MAX_LAYOUT), "K reset, layout");
_Static_assert(IMB_OSD_K_RESET_REDUCED == K_RESET_OF(IMB_OSD_K_MAX_REDUCED), "K reset, reduced");
_Static_assert(IMB_OSD_RESET_FULL == 0x00042000u && IMB_OSD_RESET_FULL == OSD_RESET_OF(IMB_OSD_K_RESET_FULL),
               "CFG_OSD reset, full");
_Static_assert(IMB_OSD_RESET_LAYOUT == 0x00041000u && IMB_OSD_RESET_LAYOUT == OSD_RESET_OF(IMB_OSD_K_RESET_LAYOUT),
               "CFG_OSD reset, layout");
_Static_assert(IMB_OSD_RESET_REDUCED == 0x00040600u
               && IMB_OSD_RESET_REDUCED == OSD_RESET_OF(IMB_OSD_K_RESET_REDUCED), "CFG_OSD reset, reduced");

/* CFG_OSD_LIMITS */
_Static_assert(IMB_REG_CFG_OSD_LIMITS == 0x120u, "CFG_OSD_LIMITS");
_Static_assert(IMB_OSD_LIMITS_THRESHOLD_SHIFT == 0u
               && FIELD_IS(IMB_OSD_LIMITS_THRESHOLD_MASK, IMB_OSD_LIMITS_THRESHOLD_SHIFT, 7), "threshold");
_Static_assert(IMB_OSD_LIMITS_COST_LIMIT_SHIFT == 16u
               && FIELD_IS(IMB_OSD_LIMITS_COST_LIMIT_MASK, IMB_OSD_LIMITS_COST_LIMIT_SHIFT, 13), "cost limit");
_Static_assert(IMB_OSD_LIMITS_RESET == 0x1FFF0000u, "CFG_OSD_LIMITS reset");

/* rule 9, decision beat and ID */
_Static_assert(IMB_CERR_OSD == 1u << 9 && IMB_COMMIT_ERROR_MASK == 0x3FFu, "rule 9");
_Static_assert(IMB_DECISION_OSD_SHIFT == 57u && IMB_DECISION_OSD_MASK == 1ull << 57, "OSD bit");
_Static_assert(IMB_STATUS_CORE_BUSY_MASK == 1u << 4, "decoder busy");
_Static_assert(IMB_ID_VALUE == 0x494D4203u, "ID");

int main(void)
{
  return 0;
}
