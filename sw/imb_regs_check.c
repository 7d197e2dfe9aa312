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

/* rule 9, decision beat */
_Static_assert(IMB_CERR_OSD == 1u << 9, "rule 9");
_Static_assert(IMB_DECISION_OSD_SHIFT == 57u && IMB_DECISION_OSD_MASK == 1ull << 57, "OSD bit");
_Static_assert(IMB_STATUS_CORE_BUSY_MASK == 1u << 4, "decoder busy");

/* erasure statistics */
_Static_assert(IMB_REG_STAT_ERASED == 0x098u, "STAT_ERASED");
_Static_assert(IMB_REG_STAT_ERASED_ACCEPTS == 0x09Cu, "STAT_ERASED_ACCEPTS");
_Static_assert(IMB_REG_STAT_LIMIT_REJECTS == 0x0A0u, "STAT_LIMIT_REJECTS");
_Static_assert(IMB_REG_ERASED_HIST(0) == 0x0C0u && IMB_REG_ERASED_HIST(15) == 0x0FCu, "ERASED_HIST");
_Static_assert(IMB_REG_ERASED_HIST(IMB_HIST_BINS) == IMB_REG_CFG_GEOMETRY, "ERASED_HIST ends below the banks");

/* CFG_ERASURE, FB held at the width of FW_MAX */
#define FIELD_HOLDS(mask, shift, value) ((((mask) >> (shift)) & (value)) == (value))

_Static_assert(IMB_REG_CFG_ERASURE == 0x124u, "CFG_ERASURE");
_Static_assert(IMB_ERASURE_FLAG_BEATS_SHIFT == 0u
               && FIELD_IS(IMB_ERASURE_FLAG_BEATS_MASK, IMB_ERASURE_FLAG_BEATS_SHIFT, 5), "flag beats");
_Static_assert(IMB_ERASURE_BIN_SHIFT_SHIFT == 5u
               && FIELD_IS(IMB_ERASURE_BIN_SHIFT_MASK, IMB_ERASURE_BIN_SHIFT_SHIFT, 3), "histogram bin shift");
_Static_assert(IMB_ERASURE_PRIOR_SHIFT == 8u && FIELD_IS(IMB_ERASURE_PRIOR_MASK, IMB_ERASURE_PRIOR_SHIFT, 7),
               "erasure prior");
_Static_assert(IMB_ERASURE_LIMIT_SHIFT == 16u && FIELD_IS(IMB_ERASURE_LIMIT_MASK, IMB_ERASURE_LIMIT_SHIFT, 16),
               "erasure limit");
_Static_assert(IMB_ERASURE_LIMIT_RESET == 0xFFFFu
               && IMB_ERASURE_RESET == 0xFFFF0000u
               && IMB_ERASURE_RESET == IMB_ERASURE_LIMIT_RESET << IMB_ERASURE_LIMIT_SHIFT, "CFG_ERASURE reset");
_Static_assert(IMB_FW_MAX_FULL == 24u && IMB_FW_MAX_LAYOUT == 24u && IMB_FW_MAX_REDUCED == 6u, "FW_MAX");
_Static_assert(FIELD_HOLDS(IMB_ERASURE_FLAG_BEATS_MASK, IMB_ERASURE_FLAG_BEATS_SHIFT, IMB_FW_MAX_FULL),
               "FB up to FW_MAX");

/* CFG_ERASURE_SOURCE_c, one per block-column of the full build */
_Static_assert(IMB_REG_CFG_ERASURE_SOURCE(0) == 0x180u && IMB_REG_CFG_ERASURE_SOURCE(23) == 0x1DCu,
               "CFG_ERASURE_SOURCE");
_Static_assert(IMB_ERASURE_SOURCES == IMB_FW_MAX_FULL, "one source per block-column");
_Static_assert(IMB_ERASURE_SOURCE_ENABLE_SHIFT == 0u
               && FIELD_IS(IMB_ERASURE_SOURCE_ENABLE_MASK, IMB_ERASURE_SOURCE_ENABLE_SHIFT, 1), "source enable");
_Static_assert(IMB_ERASURE_SOURCE_WORD_SHIFT == 8u
               && FIELD_IS(IMB_ERASURE_SOURCE_WORD_MASK, IMB_ERASURE_SOURCE_WORD_SHIFT, 5), "flag word index");
_Static_assert(FIELD_HOLDS(IMB_ERASURE_SOURCE_WORD_MASK, IMB_ERASURE_SOURCE_WORD_SHIFT, IMB_FW_MAX_FULL - 1u),
               "flag word index up to FW_MAX - 1");
_Static_assert(IMB_ERASURE_SOURCE_RESET == 0u, "CFG_ERASURE_SOURCE reset");

/* rule 10 and erased bit */
_Static_assert(IMB_CERR_ERASURE == 1u << 10, "rule 10");
_Static_assert(IMB_DECISION_ERASED_SHIFT == 58u && IMB_DECISION_ERASED_MASK == 1ull << 58, "erased bit");

/* DEM fields of the bank */
_Static_assert(IMB_REG_CFG_DEM == 0x12Cu && IMB_REG_CFG_DEM_SOURCE == 0x130u, "CFG_DEM, CFG_DEM_SOURCE");
_Static_assert(IMB_REG_CFG_DEM_COMMIT_MASK(0) == 0x134u && IMB_REG_CFG_DEM_COMMIT_MASK(1) == 0x138u,
               "CFG_DEM_COMMIT_MASK");
_Static_assert(IMB_DEM_NX_SHIFT == 0u && FIELD_IS(IMB_DEM_NX_MASK, IMB_DEM_NX_SHIFT, 7), "NX");
_Static_assert(IMB_DEM_NX_MAX_FULL == 64u && IMB_DEM_NX_MAX_LAYOUT == 16u && IMB_DEM_NX_MAX_REDUCED == 4u, "NX limit");
_Static_assert(FIELD_HOLDS(IMB_DEM_NX_MASK, IMB_DEM_NX_SHIFT, IMB_DEM_NX_MAX_FULL), "NX up to Z_MAX");
_Static_assert(IMB_DEM_SOURCE_ENABLE_SHIFT == IMB_ERASURE_SOURCE_ENABLE_SHIFT
               && IMB_DEM_SOURCE_ENABLE_MASK == IMB_ERASURE_SOURCE_ENABLE_MASK
               && IMB_DEM_SOURCE_WORD_SHIFT == IMB_ERASURE_SOURCE_WORD_SHIFT
               && IMB_DEM_SOURCE_WORD_MASK == IMB_ERASURE_SOURCE_WORD_MASK, "DEM source as a block-column's");
_Static_assert(IMB_DEM_RESET == 0u && IMB_DEM_SOURCE_RESET == 0u && IMB_DEM_COMMIT_MASK_RESET == 0u, "DEM resets");

/* permutation slots, 0x800 to 0xBFF */
_Static_assert(IMB_REG_CFG_PERM(0, 0) == 0x800u && IMB_REG_CFG_PERM(0, 1) == 0x840u && IMB_REG_CFG_PERM(1, 0) == 0x880u,
               "CFG_PERM");
_Static_assert(IMB_REG_CFG_PERM_MASK(0, 0, 0) == 0x804u && IMB_REG_CFG_PERM_MASK(0, 0, 1) == 0x808u, "CFG_PERM_MASK");
_Static_assert(IMB_REG_CFG_PERM_SETTING(0, 0, 0) == 0x80Cu && IMB_REG_CFG_PERM_SETTING(0, 0, 10) == 0x834u,
               "CFG_PERM_SETTING");
_Static_assert(IMB_REG_CFG_PERM_SETTING(7, 1, IMB_PERM_SETTING_WORDS + 1u) == 0xBFCu, "last word of the slot space");
_Static_assert(IMB_PERM_SLOTS * IMB_PERM_SLOT_BYTES == IMB_PERM_ROW_BYTES, "two slots a row");
_Static_assert(4u * (1u + IMB_PERM_MASK_WORDS + IMB_PERM_SETTING_WORDS) <= IMB_PERM_SLOT_BYTES, "slot words");
_Static_assert(IMB_PERM_ENABLE_SHIFT == 0u && FIELD_IS(IMB_PERM_ENABLE_MASK, IMB_PERM_ENABLE_SHIFT, 1), "enable");
_Static_assert(IMB_PERM_SETTING_BITS_FULL == 11u * 64u / 2u && IMB_PERM_SETTING_BITS_LAYOUT == 7u * 16u / 2u
               && IMB_PERM_SETTING_BITS_REDUCED == 3u * 4u / 2u, "network setting bits, S x N / 2");
_Static_assert(IMB_PERM_SETTING_WORDS == (IMB_PERM_SETTING_BITS_FULL + 31u) / 32u, "setting words");
_Static_assert(IMB_PERM_RESET == 0u, "CFG_PERM reset");

/* DEM words of the tables */
_Static_assert(IMB_REG_CFG_LLR_DEM(0) == 0x1800u && IMB_REG_CFG_LLR_DEM(63) == 0x183Cu, "LLR table, DEM word");
_Static_assert(IMB_REG_CFG_LLR_DEM(0) == IMB_REG_CFG_LLR(32, 0), "DEM word at block-column 32 of the LLR map");
_Static_assert(IMB_REG_CFG_SUPPORT_DEM(0, 0) == 0x3000u && IMB_REG_CFG_SUPPORT_DEM(15, 1) == 0x307Cu,
               "support table, DEM word");
_Static_assert(IMB_REG_CFG_SUPPORT_DEM(0, 0) == IMB_REG_CFG_SUPPORT(32, 0, 0),
               "DEM word at block-column 32 of the support map");

/* rules 11 to 13 and ID */
_Static_assert(IMB_CERR_DEM_CONNECT == 1u << 11 && IMB_CERR_DEM_WEIGHT == 1u << 12 && IMB_CERR_DEM_SLIDING == 1u << 13
               && IMB_COMMIT_ERROR_MASK == 0x3FFFu, "rules 11 to 13");
_Static_assert(IMB_ID_VALUE == 0x494D4205u, "ID");

int main(void)
{
  return 0;
}
