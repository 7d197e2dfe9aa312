#ifndef IMB_REGS_H
#define IMB_REGS_H

/* byte offsets from the instance base */
#define IMB_REG_ID                  0x000u
#define IMB_REG_CTRL                0x004u
#define IMB_REG_CMD                 0x008u
#define IMB_REG_STATUS              0x00Cu
#define IMB_REG_IRQ_STATUS          0x010u
#define IMB_REG_IRQ_ENABLE          0x014u
#define IMB_REG_COMMIT_ERROR        0x018u

/* statistics snapshot */
#define IMB_REG_STAT_DECISIONS      0x020u
#define IMB_REG_STAT_ACCEPTS        0x024u
#define IMB_REG_STAT_CONVERGED      0x028u
#define IMB_REG_STAT_FRAME_ERRORS   0x02Cu
#define IMB_REG_STAT_TIMEOUTS       0x030u
#define IMB_REG_STAT_TAG_GAPS       0x034u
#define IMB_REG_HIST_BASE           0x040u
#define IMB_HIST_BINS               16u
#define IMB_HIST_BIN_SHIFT          3u
#define IMB_REG_HIST(bin)           (IMB_REG_HIST_BASE + 4u * (unsigned)(bin))
#define IMB_REG_STAT_WINDOWS        0x084u
#define IMB_REG_STAT_OVERRUNS       0x088u
#define IMB_REG_STAT_OSD_RUNS       0x08Cu
#define IMB_REG_STAT_OSD_SOLVED     0x090u
#define IMB_REG_STAT_OSD_ACCEPTS    0x094u
#define IMB_REG_STAT_ERASED         0x098u
#define IMB_REG_STAT_ERASED_ACCEPTS 0x09Cu
#define IMB_REG_STAT_LIMIT_REJECTS  0x0A0u

/* erased-count histogram, bin min(count, 15) */
#define IMB_REG_ERASED_HIST_BASE    0x0C0u
#define IMB_REG_ERASED_HIST(bin)    (IMB_REG_ERASED_HIST_BASE + 4u * (unsigned)(bin))

/* OSD histograms, served with the statistics although they sit above 0x100 */
#define IMB_REG_OSD_CONF_HIST_BASE  0x400u
#define IMB_REG_OSD_CONF_HIST(bin)  (IMB_REG_OSD_CONF_HIST_BASE + 4u * (unsigned)(bin))
#define IMB_REG_OSD_COST_HIST_BASE  0x440u
#define IMB_REG_OSD_COST_HIST(bin)  (IMB_REG_OSD_COST_HIST_BASE + 4u * (unsigned)(bin))
#define IMB_OSD_CONF_BIN_SHIFT      3u
/* cost bin 15 also counts every cost above 255 */
#define IMB_OSD_COST_BIN_SHIFT      4u

/* shadow bank configuration */
#define IMB_REG_CFG_GEOMETRY        0x100u
#define IMB_REG_CFG_DECODE          0x104u
#define IMB_REG_CFG_THRESHOLD       0x108u
#define IMB_REG_CFG_DEADLINE        0x10Cu
#define IMB_REG_CFG_SLIDING         0x114u
#define IMB_REG_CFG_COMMIT_MASK     0x118u
#define IMB_REG_CFG_OSD             0x11Cu
#define IMB_REG_CFG_OSD_LIMITS      0x120u
#define IMB_REG_CFG_ERASURE         0x124u
#define IMB_REG_CFG_DEM             0x12Cu
#define IMB_REG_CFG_DEM_SOURCE      0x130u
#define IMB_REG_CFG_DEM_COMMIT_MASK_BASE 0x134u
#define IMB_REG_CFG_OUTCOME_MAP_BASE 0x140u
#define IMB_REG_CFG_ERASURE_SOURCE_BASE 0x180u
#define IMB_REG_CFG_SLOT_BASE       0x200u
#define IMB_REG_CFG_LLR_BASE        0x1000u
#define IMB_REG_CFG_SUPPORT_BASE    0x2000u
#define IMB_REG_CFG_PERM_BASE       0x800u
#define IMB_REG_CFG_LLR_DEM_BASE    0x1800u
#define IMB_REG_CFG_SUPPORT_DEM_BASE 0x3000u

#define IMB_OUTCOME_BITS            16u
#define IMB_SLOTS_PER_ROW           16u
#define IMB_REG_CFG_OUTCOME_MAP(row) \
  (IMB_REG_CFG_OUTCOME_MAP_BASE + 4u * (unsigned)(row))
#define IMB_REG_CFG_SLOT(row, slot) \
  (IMB_REG_CFG_SLOT_BASE + 4u * ((unsigned)(row) * IMB_SLOTS_PER_ROW + (unsigned)(slot)))
#define IMB_ERASURE_SOURCES         24u
#define IMB_REG_CFG_ERASURE_SOURCE(col) \
  (IMB_REG_CFG_ERASURE_SOURCE_BASE + 4u * (unsigned)(col))

/* four lanes of 8-bit log-likelihood per word, lane 4w+b in byte b */
#define IMB_REG_CFG_LLR(col, lane) \
  (IMB_REG_CFG_LLR_BASE + 64u * (unsigned)(col) + ((unsigned)(lane) & ~3u))
#define IMB_CFG_LLR_SHIFT(lane)     (8u * ((unsigned)(lane) & 3u))
#define IMB_CFG_LLR_MASK            0xFFu

/* support words hold lanes 32*half to 32*half+31 of one logical */
#define IMB_REG_CFG_SUPPORT(col, logical, half) \
  (IMB_REG_CFG_SUPPORT_BASE + 128u * (unsigned)(col) + 8u * (unsigned)(logical) + 4u * (unsigned)(half))

/* lanes 32*half to 32*half+31 of the DEM commit mask */
#define IMB_REG_CFG_DEM_COMMIT_MASK(half) \
  (IMB_REG_CFG_DEM_COMMIT_MASK_BASE + 4u * (unsigned)(half))

/* permutation slot k of block-row r: enable word, two lane mask words, eleven setting words. Rows at or
   above the build's MB_MAX are unmapped. */
#define IMB_PERM_SLOTS              2u
#define IMB_PERM_ROW_BYTES          128u
#define IMB_PERM_SLOT_BYTES         64u
#define IMB_PERM_MASK_WORDS         2u
#define IMB_PERM_SETTING_WORDS      11u
#define IMB_REG_CFG_PERM(row, k) \
  (IMB_REG_CFG_PERM_BASE + IMB_PERM_ROW_BYTES * (unsigned)(row) + IMB_PERM_SLOT_BYTES * (unsigned)(k))
#define IMB_REG_CFG_PERM_MASK(row, k, half) (IMB_REG_CFG_PERM(row, k) + 4u + 4u * (unsigned)(half))
#define IMB_REG_CFG_PERM_SETTING(row, k, word) (IMB_REG_CFG_PERM(row, k) + 12u + 4u * (unsigned)(word))

/* DEM words of the tables, in the layout of a block-column's words */
#define IMB_REG_CFG_LLR_DEM(lane)   (IMB_REG_CFG_LLR_DEM_BASE + ((unsigned)(lane) & ~3u))
#define IMB_REG_CFG_SUPPORT_DEM(logical, half) \
  (IMB_REG_CFG_SUPPORT_DEM_BASE + 8u * (unsigned)(logical) + 4u * (unsigned)(half))

/* ID */
#define IMB_ID_VALUE                0x494D4205u

/* CTRL */
#define IMB_CTRL_ENABLE_SHIFT       0u
#define IMB_CTRL_ENABLE_MASK        0x00000001u
#define IMB_CTRL_RESET              0x00000000u

/* CMD, write only, reads 0 */
#define IMB_CMD_COMMIT_SHIFT        0u
#define IMB_CMD_COMMIT_MASK         0x00000001u
#define IMB_CMD_FLUSH_SHIFT         1u
#define IMB_CMD_FLUSH_MASK          0x00000002u
#define IMB_CMD_SNAPSHOT_SHIFT      2u
#define IMB_CMD_SNAPSHOT_MASK       0x00000004u
#define IMB_CMD_CLEAR_SHIFT         3u
#define IMB_CMD_CLEAR_MASK          0x00000008u

/* STATUS */
#define IMB_STATUS_CONFIGURED_SHIFT 0u
#define IMB_STATUS_CONFIGURED_MASK  0x00000001u
#define IMB_STATUS_COMMIT_BUSY_SHIFT 1u
#define IMB_STATUS_COMMIT_BUSY_MASK 0x00000002u
#define IMB_STATUS_ACTIVE_BANK_SHIFT 2u
#define IMB_STATUS_ACTIVE_BANK_MASK 0x00000004u
#define IMB_STATUS_INGEST_BUSY_SHIFT 3u
#define IMB_STATUS_INGEST_BUSY_MASK 0x00000008u
#define IMB_STATUS_CORE_BUSY_SHIFT  4u
#define IMB_STATUS_CORE_BUSY_MASK   0x00000010u
#define IMB_STATUS_RESET            0x00000000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE share the bit layout */
#define IMB_IRQ_COMMIT_DONE_SHIFT   0u
#define IMB_IRQ_COMMIT_DONE_MASK    0x00000001u
#define IMB_IRQ_COMMIT_ERROR_SHIFT  1u
#define IMB_IRQ_COMMIT_ERROR_MASK   0x00000002u
#define IMB_IRQ_FRAME_ERROR_SHIFT   2u
#define IMB_IRQ_FRAME_ERROR_MASK    0x00000004u
#define IMB_IRQ_TAG_GAP_SHIFT       3u
#define IMB_IRQ_TAG_GAP_MASK        0x00000008u
#define IMB_IRQ_TIMEOUT_SHIFT       4u
#define IMB_IRQ_TIMEOUT_MASK        0x00000010u
#define IMB_IRQ_OVERRUN_SHIFT       5u
#define IMB_IRQ_OVERRUN_MASK        0x00000020u
#define IMB_IRQ_ALL_MASK            0x0000003Fu
#define IMB_IRQ_STATUS_RESET        0x00000000u
#define IMB_IRQ_ENABLE_RESET        0x00000000u

/* COMMIT_ERROR, one bit per failed rule */
#define IMB_COMMIT_ERROR_MASK       0x00003FFFu
#define IMB_CERR_GEOMETRY           0x00000001u
#define IMB_CERR_FRAMING            0x00000002u
#define IMB_CERR_SLOT_COL           0x00000004u
#define IMB_CERR_SLOT_DUP           0x00000008u
#define IMB_CERR_SHIFT              0x00000010u
#define IMB_CERR_COL_WEIGHT         0x00000020u
#define IMB_CERR_ITER_CAP           0x00000040u
#define IMB_CERR_DECODE             0x00000080u
#define IMB_CERR_SLIDING            0x00000100u
#define IMB_CERR_OSD                0x00000200u
#define IMB_CERR_ERASURE            0x00000400u
#define IMB_CERR_DEM_CONNECT        0x00000800u
#define IMB_CERR_DEM_WEIGHT         0x00001000u
#define IMB_CERR_DEM_SLIDING        0x00002000u
#define IMB_COMMIT_ERROR_RESET      0x00000000u

/* CFG_GEOMETRY */
#define IMB_GEOMETRY_MB_SHIFT       0u
#define IMB_GEOMETRY_MB_MASK        0x0000000Fu
#define IMB_GEOMETRY_NB_SHIFT       4u
#define IMB_GEOMETRY_NB_MASK        0x000001F0u
#define IMB_GEOMETRY_Z_SHIFT        9u
#define IMB_GEOMETRY_Z_MASK         0x0000FE00u
#define IMB_GEOMETRY_ROUNDS_SHIFT   16u
#define IMB_GEOMETRY_ROUNDS_MASK    0x000F0000u
#define IMB_GEOMETRY_BPR_SHIFT      20u
#define IMB_GEOMETRY_BPR_MASK       0x00F00000u
#define IMB_GEOMETRY_RESET          0x00000000u

/* CFG_DECODE */
#define IMB_DECODE_NORM_SHIFT       0u
#define IMB_DECODE_NORM_MASK        0x0000001Fu
#define IMB_DECODE_ITER_CAP_SHIFT   8u
#define IMB_DECODE_ITER_CAP_MASK    0x00003F00u
#define IMB_DECODE_LOGICALS_SHIFT   16u
#define IMB_DECODE_LOGICALS_MASK    0x001F0000u
#define IMB_DECODE_NORM_RESET       14u
#define IMB_DECODE_ITER_CAP_RESET   32u
#define IMB_DECODE_RESET            0x0000200Eu

/* CFG_THRESHOLD */
#define IMB_THRESHOLD_VALUE_SHIFT   0u
#define IMB_THRESHOLD_VALUE_MASK    0x0000007Fu
#define IMB_THRESHOLD_CHECK_MASK_SHIFT 16u
#define IMB_THRESHOLD_CHECK_MASK_MASK 0xFFFF0000u
#define IMB_THRESHOLD_RESET         0x00000000u

/* CFG_DEADLINE, in cycles */
#define IMB_DEADLINE_SHIFT          0u
#define IMB_DEADLINE_MASK           0x00000FFFu
#define IMB_DEADLINE_RESET          0x000001B0u

/* CFG_SLIDING, commit rounds C in bits 7:4 */
#define IMB_SLIDING_ENABLE_SHIFT    0u
#define IMB_SLIDING_ENABLE_MASK     0x00000001u
#define IMB_SLIDING_COMMIT_ROUNDS_SHIFT 4u
#define IMB_SLIDING_COMMIT_ROUNDS_MASK 0x000000F0u
#define IMB_SLIDING_RESET           0x00000000u

/* CFG_COMMIT_MASK, bit c set when a middle window commits block-column c */
#define IMB_COMMIT_MASK_SHIFT       0u
#define IMB_COMMIT_MASK_MASK        0x00FFFFFFu
#define IMB_COMMIT_MASK_RESET       0x00000000u

/* CFG_OSD, K from 1 to the build's K_MAX and order L up to 4 when enabled.
   K resets to the smaller of 32 and K_MAX, so K and the register's reset value
   are given for each build. */
#define IMB_OSD_ENABLE_SHIFT        0u
#define IMB_OSD_ENABLE_MASK         0x00000001u
#define IMB_OSD_ACCEPT_SHIFT        1u
#define IMB_OSD_ACCEPT_MASK         0x00000002u
#define IMB_OSD_K_SHIFT             8u
#define IMB_OSD_K_MASK              0x00003F00u
#define IMB_OSD_ORDER_SHIFT         16u
#define IMB_OSD_ORDER_MASK          0x00070000u
#define IMB_OSD_K_MAX_FULL          32u
#define IMB_OSD_K_MAX_LAYOUT        16u
#define IMB_OSD_K_MAX_REDUCED       6u
#define IMB_OSD_K_RESET_FULL        32u
#define IMB_OSD_K_RESET_LAYOUT      16u
#define IMB_OSD_K_RESET_REDUCED     6u
#define IMB_OSD_ORDER_RESET         4u
#define IMB_OSD_ORDER_MAX           4u
#define IMB_OSD_RESET_FULL          0x00042000u
#define IMB_OSD_RESET_LAYOUT        0x00041000u
#define IMB_OSD_RESET_REDUCED       0x00040600u

/* CFG_OSD_LIMITS */
#define IMB_OSD_LIMITS_THRESHOLD_SHIFT  0u
#define IMB_OSD_LIMITS_THRESHOLD_MASK   0x0000007Fu
#define IMB_OSD_LIMITS_COST_LIMIT_SHIFT 16u
#define IMB_OSD_LIMITS_COST_LIMIT_MASK  0x1FFF0000u
#define IMB_OSD_LIMITS_RESET            0x1FFF0000u

/* CFG_ERASURE, off with FB 0. With FB > 0 a window holds ROUNDS x FB flag words,
   at most FW_MAX, which equals NB_MAX in every build. */
#define IMB_ERASURE_FLAG_BEATS_SHIFT 0u
#define IMB_ERASURE_FLAG_BEATS_MASK 0x0000001Fu
#define IMB_ERASURE_BIN_SHIFT_SHIFT 5u
#define IMB_ERASURE_BIN_SHIFT_MASK  0x000000E0u
#define IMB_ERASURE_PRIOR_SHIFT     8u
#define IMB_ERASURE_PRIOR_MASK      0x00007F00u
#define IMB_ERASURE_LIMIT_SHIFT     16u
#define IMB_ERASURE_LIMIT_MASK      0xFFFF0000u
#define IMB_ERASURE_LIMIT_RESET     0xFFFFu
#define IMB_ERASURE_RESET           0xFFFF0000u
#define IMB_FW_MAX_FULL             24u
#define IMB_FW_MAX_LAYOUT           24u
#define IMB_FW_MAX_REDUCED          6u

/* CFG_ERASURE_SOURCE_c, sources at or above the build's NB_MAX read 0 and ignore writes */
#define IMB_ERASURE_SOURCE_ENABLE_SHIFT 0u
#define IMB_ERASURE_SOURCE_ENABLE_MASK 0x00000001u
#define IMB_ERASURE_SOURCE_WORD_SHIFT 8u
#define IMB_ERASURE_SOURCE_WORD_MASK 0x00001F00u
#define IMB_ERASURE_SOURCE_RESET    0x00000000u

/* CFG_OUTCOME_MAP row i, bit j: correction bit j flips outcome bit i */
#define IMB_OUTCOME_MAP_SHIFT       0u
#define IMB_OUTCOME_MAP_MASK        0x0000FFFFu
#define IMB_OUTCOME_MAP_RESET(row)  (1u << (unsigned)(row))

/* CFG_SLOT, slots SLOTS to 15 of a row (12 up, 4 up in the reduced build) read 0 and ignore writes */
#define IMB_SLOT_SHIFT_SHIFT        0u
#define IMB_SLOT_SHIFT_MASK         0x0000003Fu
#define IMB_SLOT_COL_SHIFT          8u
#define IMB_SLOT_COL_MASK           0x00001F00u
#define IMB_SLOT_VALID_SHIFT        16u
#define IMB_SLOT_VALID_MASK         0x00010000u
#define IMB_SLOT_RESET              0x00000000u

/* CFG_DEM, NX held at 7, 5 and 3 bits in the full, layout and reduced builds, at most Z_MAX for a commit */
#define IMB_DEM_NX_SHIFT            0u
#define IMB_DEM_NX_MASK             0x0000007Fu
#define IMB_DEM_NX_MAX_FULL         64u
#define IMB_DEM_NX_MAX_LAYOUT       16u
#define IMB_DEM_NX_MAX_REDUCED      4u
#define IMB_DEM_RESET               0x00000000u

/* CFG_DEM_SOURCE, the erasure source of the DEM block-column */
#define IMB_DEM_SOURCE_ENABLE_SHIFT 0u
#define IMB_DEM_SOURCE_ENABLE_MASK  0x00000001u
#define IMB_DEM_SOURCE_WORD_SHIFT   8u
#define IMB_DEM_SOURCE_WORD_MASK    0x00001F00u
#define IMB_DEM_SOURCE_RESET        0x00000000u

/* CFG_DEM_COMMIT_MASK_h and CFG_PERM_MASK_r_k_h, bits at and above Z_MAX read 0 and ignore writes */
#define IMB_DEM_COMMIT_MASK_RESET   0x00000000u

/* CFG_PERM_r_k, CFG_PERM_SETTING_r_k_t: setting bits past the build's last bit read 0 and ignore writes */
#define IMB_PERM_ENABLE_SHIFT       0u
#define IMB_PERM_ENABLE_MASK        0x00000001u
#define IMB_PERM_SETTING_BITS_FULL    352u
#define IMB_PERM_SETTING_BITS_LAYOUT  56u
#define IMB_PERM_SETTING_BITS_REDUCED 6u
#define IMB_PERM_RESET              0x00000000u

/* decision beat on the output stream, 64 bits */
#define IMB_DECISION_TAG_SHIFT        0u
#define IMB_DECISION_TAG_MASK         0x00000000000000FFull
#define IMB_DECISION_ACCEPT_SHIFT     8u
#define IMB_DECISION_ACCEPT_MASK      0x0000000000000100ull
#define IMB_DECISION_CONVERGED_SHIFT  9u
#define IMB_DECISION_CONVERGED_MASK   0x0000000000000200ull
#define IMB_DECISION_STATUS_SHIFT     10u
#define IMB_DECISION_STATUS_MASK      0x0000000000000C00ull
#define IMB_DECISION_ITERATIONS_SHIFT 12u
#define IMB_DECISION_ITERATIONS_MASK  0x000000000003F000ull
#define IMB_DECISION_CONFIDENCE_SHIFT 18u
#define IMB_DECISION_CONFIDENCE_MASK  0x0000000001FC0000ull
#define IMB_DECISION_CORRECTION_SHIFT 25u
#define IMB_DECISION_CORRECTION_MASK  0x000001FFFE000000ull
#define IMB_DECISION_CORRECTED_SHIFT  41u
#define IMB_DECISION_CORRECTED_MASK   0x01FFFE0000000000ull
#define IMB_DECISION_OSD_SHIFT        57u
#define IMB_DECISION_OSD_MASK         0x0200000000000000ull
#define IMB_DECISION_ERASED_SHIFT     58u
#define IMB_DECISION_ERASED_MASK      0x0400000000000000ull
#define IMB_DECISION_STATUS_DECODED     0u
#define IMB_DECISION_STATUS_FRAME_ERROR 1u
#define IMB_DECISION_STATUS_TIMEOUT     2u

/* syndrome stream sideband, 27 bits */
#define IMB_TUSER_TAG_SHIFT         0u
#define IMB_TUSER_TAG_MASK          0x000000FFu
#define IMB_TUSER_ROUND_SHIFT       8u
#define IMB_TUSER_ROUND_MASK        0x00000700u
#define IMB_TUSER_OUTCOME_SHIFT     11u
#define IMB_TUSER_OUTCOME_MASK      0x07FFF800u

#endif
