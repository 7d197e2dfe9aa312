package imb_pkg;

  // geometry limits
`ifdef IMB_SMALL
  localparam int unsigned Z_MAX = 4;
  localparam int unsigned MB_MAX = 3;
  localparam int unsigned NB_MAX = 6;
  localparam int unsigned SLOTS = 4;
`elsif IMB_LAYOUT
  localparam int unsigned Z_MAX = 16;
  localparam int unsigned MB_MAX = 8;
  localparam int unsigned NB_MAX = 24;
  localparam int unsigned SLOTS = 12;
`else
  localparam int unsigned Z_MAX = 64;
  localparam int unsigned MB_MAX = 8;
  localparam int unsigned NB_MAX = 24;
  localparam int unsigned SLOTS = 12;
`endif
  localparam int unsigned COL_WEIGHT_MAX = 6;
  localparam int unsigned ITER_CAP_MAX = 32;
  localparam int unsigned LOGICALS = 16;
  localparam int unsigned WINDOWS = 2;
  localparam int unsigned BANKS = 2;

  // ordered-statistics post-processor: candidates, sweep order, candidates per build group
`ifdef IMB_SMALL
  localparam int unsigned K_MAX = 6;
`elsif IMB_LAYOUT
  localparam int unsigned K_MAX = 16;
`else
  localparam int unsigned K_MAX = 32;
`endif
  localparam int unsigned OSD_ORDER_MAX = 4;
  localparam int unsigned OSD_SOLUTIONS = 1 + OSD_ORDER_MAX + OSD_ORDER_MAX * (OSD_ORDER_MAX - 1) / 2;
  localparam int unsigned OSD_GROUP = 8;
  localparam int unsigned OSD_GROUPS = (K_MAX + OSD_GROUP - 1) / OSD_GROUP;

  // pipeline depth D: a layer issued D or more cycles after another sees its write-back
  localparam int unsigned PIPE_DEPTH = 4;

  // field widths
  localparam int unsigned Z_W = $clog2(Z_MAX + 1);
  localparam int unsigned SHIFT_W = (Z_MAX > 1) ? $clog2(Z_MAX) : 1;
  localparam int unsigned LANE_W = SHIFT_W;
  localparam int unsigned MB_W = $clog2(MB_MAX + 1);
  localparam int unsigned ROW_W = (MB_MAX > 1) ? $clog2(MB_MAX) : 1;
  localparam int unsigned NB_W = $clog2(NB_MAX + 1);
  localparam int unsigned COL_W = (NB_MAX > 1) ? $clog2(NB_MAX) : 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ITER_W = $clog2(ITER_CAP_MAX + 1);
  localparam int unsigned LOGICAL_CNT_W = $clog2(LOGICALS + 1);
  localparam int unsigned TAG_W = 8;
  localparam int unsigned ROUND_W = 3;
  localparam int unsigned OUTCOME_W = 16;
  localparam int unsigned CORRECTION_W = LOGICALS;
  localparam int unsigned CYCLES_W = 12;
  localparam int unsigned BANK_W = 1;
  localparam int unsigned WIN_W = 1;
  localparam int unsigned CHECKS = MB_MAX * Z_MAX;
  localparam int unsigned OSD_K_W = 6;
  localparam int unsigned OSD_ORDER_W = 3;
  localparam int unsigned OSD_POS_W = $clog2(K_MAX);
  localparam int unsigned OSD_COUNT_W = $clog2(K_MAX + 1);
  localparam int unsigned OSD_COST_W = 13;
  localparam int unsigned OSD_COST_MAX = (1 << OSD_COST_W) - 1;

  // erasure-aware priors: flag words of a window, flag beats per round, erased-column count
  localparam int unsigned FW_MAX = NB_MAX;
  localparam int unsigned FB_W = $clog2(FW_MAX + 1);
  localparam int unsigned FLAG_W = $clog2(FW_MAX);
  localparam int unsigned ERASED_W = 16;
  localparam logic [ERASED_W-1:0] ERASED_MAX = '1;
  localparam int unsigned ERASED_HIST_BINS = 16;
  localparam int unsigned ERASED_BIN_SHIFT_W = 3;

  // detector-error-model columns: the DEM word is table row and posterior column NB_MAX, and its lanes reach
  // the checks through a Benes network of BENES_N lanes in the last PERM_SLOTS slot positions of each row
  localparam int unsigned NX_W = Z_W;
  localparam int unsigned DEM_COL = NB_MAX;
  localparam int unsigned PERM_SLOTS = 2;
  localparam int unsigned PERM_FIRST_SLOT = SLOTS - PERM_SLOTS;
  localparam int unsigned BENES_LOG = (Z_MAX > 1) ? $clog2(Z_MAX) : 1;
  localparam int unsigned BENES_N = 1 << BENES_LOG;
  localparam int unsigned BENES_STAGES = 2 * BENES_LOG - 1;
  localparam int unsigned PERM_SETTING_W = BENES_STAGES * BENES_N / 2;
  localparam int unsigned PERM_SETTING_WORDS = (PERM_SETTING_W + 31) / 32;
  localparam int unsigned DEM_EDGE_COUNT_W = $clog2(COL_WEIGHT_MAX + 1);

  // number formats
  localparam int unsigned POST_W = 8;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned QMAG_W = 7;
  localparam int unsigned MAG_W = 5;
  localparam int unsigned DELTA_W = MAG_W + 2;
  localparam int unsigned NORM_W = 5;
  localparam int unsigned CONF_W = 7;
  localparam int signed POST_MAX = 127;
  localparam int unsigned MAG_MAX = 31;
  localparam int unsigned QMAG_MAX = 127;
  localparam int unsigned CONF_FULL = 127;
  localparam int unsigned OSD_KEY_W = QMAG_W;

  // stream widths
  localparam int unsigned AXIS_DATA_W = 64;
  localparam int unsigned TUSER_W = TAG_W + ROUND_W + OUTCOME_W;

  // apb
  localparam int unsigned APB_ADDR_W = 14;
  localparam int unsigned APB_DATA_W = 32;

  // register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 14'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 14'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 14'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 14'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 14'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 14'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_ERROR = 14'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 14'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_HIST_BASE = 14'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_WINDOWS = 14'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_OVERRUNS = 14'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_OSD_RUNS = 14'h008C;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_OSD_SOLVED = 14'h0090;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_OSD_ACCEPTS = 14'h0094;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_ERASED = 14'h0098;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_ERASED_ACCEPTS = 14'h009C;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_LIMIT_REJECTS = 14'h00A0;
  localparam logic [APB_ADDR_W-1:0] REG_ERASED_HIST_BASE = 14'h00C0;
  localparam logic [APB_ADDR_W-1:0] REG_OSD_CONF_HIST_BASE = 14'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_OSD_COST_HIST_BASE = 14'h0440;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_GEOMETRY = 14'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DECODE = 14'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_THRESHOLD = 14'h0108;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DEADLINE = 14'h010C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_SLIDING = 14'h0114;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_COMMIT_MASK = 14'h0118;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_OSD = 14'h011C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_OSD_LIMITS = 14'h0120;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_ERASURE = 14'h0124;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DEM = 14'h012C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DEM_SOURCE = 14'h0130;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DEM_COMMIT_MASK = 14'h0134;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_PERM_BASE = 14'h0800;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_LLR_DEM = 14'h1800;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_SUPPORT_DEM = 14'h3000;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_ERASURE_SOURCE_BASE = 14'h0180;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_OUTCOME_MAP = 14'h0140;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_SLOT_BASE = 14'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_LLR_BASE = 14'h1000;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_SUPPORT_BASE = 14'h2000;
  localparam logic [31:0] ID_VALUE = 32'h494D_4205;
  localparam int unsigned STAT_COUNTERS = 6;
  localparam int unsigned HIST_BINS = 16;

  // register reset values
  localparam logic [NORM_W-1:0] NORM_RESET = NORM_W'(14);
  localparam logic [ITER_W-1:0] ITER_CAP_RESET = ITER_W'(ITER_CAP_MAX);
  localparam logic [CYCLES_W-1:0] DEADLINE_RESET = CYCLES_W'(432);
  localparam logic [OSD_K_W-1:0] OSD_K_RESET = OSD_K_W'((K_MAX < 32) ? K_MAX : 32);
  localparam logic [OSD_ORDER_W-1:0] OSD_ORDER_RESET = OSD_ORDER_W'(4);
  localparam logic [OSD_COST_W-1:0] OSD_COST_LIMIT_RESET = OSD_COST_W'(OSD_COST_MAX);
  localparam logic [ERASED_W-1:0] ERASURE_LIMIT_RESET = ERASED_MAX;

  // worst-case core time of one job: JOB_FIXED + 2*NB + (cap + 1)*max(MB, D) + 3*D
  localparam int unsigned JOB_FIXED_CYCLES = 16;

  // OSD time O(b): OSD_FIXED_CYCLES + NB + K + 2*ceil(K/8), from the start of the pass
  localparam int unsigned OSD_FIXED_CYCLES = 16;
  localparam int unsigned OUT_FIFO_DEPTH = 4;

  // table memories: one row per bank and block-column
  localparam int unsigned TABLE_ROW_W = 5;
  localparam int unsigned TABLE_DEPTH = BANKS * (1 << TABLE_ROW_W);
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned LLR_ROW_W = Z_MAX * LLR_W;
  localparam int unsigned SUPPORT_ROW_W = LOGICALS * Z_MAX;

  typedef enum logic [1:0] {
    STATUS_DECODED = 2'd0,
    STATUS_FRAME_ERROR = 2'd1,
    STATUS_TIMEOUT = 2'd2
  } job_status_e;

  // lane vectors
  typedef logic signed [POST_W-1:0] post_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef post_t [Z_MAX-1:0] post_word_t;
  typedef delta_t [Z_MAX-1:0] delta_word_t;
  typedef logic [Z_MAX-1:0] lane_mask_t;
  typedef lane_mask_t [MB_MAX-1:0] window_syndrome_t;

  // code configuration of one bank
  typedef struct packed {
    logic valid;
    logic [COL_W-1:0] col;
    logic [SHIFT_W-1:0] shift;
  } slot_t;

  typedef slot_t [SLOTS-1:0] row_slots_t;

  typedef struct packed {
    logic [MB_W-1:0] beats_per_round;
    logic [MB_W-1:0] rounds;
    logic [Z_W-1:0]  z;
    logic [NB_W-1:0] nb;
    logic [MB_W-1:0] mb;
  } geometry_t;

  // sliding-window mode: window of ROUNDS rounds stepping by commit_rounds
  typedef struct packed {
    logic enable;
    logic [MB_W-1:0] commit_rounds;
    logic [NB_MAX-1:0] commit_mask;
  } sliding_cfg_t;

  // ordered-statistics post-processor of a bank
  typedef struct packed {
    logic enable;
    logic accept;
    logic [OSD_K_W-1:0] k;
    logic [OSD_ORDER_W-1:0] order;
    logic [CONF_W-1:0] threshold;
    logic [OSD_COST_W-1:0] cost_limit;
  } osd_cfg_t;

  // erasure source of a block-column: lane i is erased when the source is enabled and lane i of flag word
  // word is set
  typedef struct packed {
    logic enable;
    logic [FLAG_W-1:0] word;
  } erasure_source_t;

  // erasure-aware priors of a bank, off with flag_beats 0
  typedef struct packed {
    logic [FB_W-1:0] flag_beats;
    logic [ERASED_BIN_SHIFT_W-1:0] bin_shift;
    logic [QMAG_W-1:0] prior;
    logic [ERASED_W-1:0] limit;
    erasure_source_t [NB_MAX-1:0] source;
  } erasure_cfg_t;

  // permutation slot position k of a block-row: check lane mask and network setting; its enable is a bank field
  typedef struct packed {
    lane_mask_t mask;
    logic [PERM_SETTING_W-1:0] setting;
  } perm_slot_t;

  typedef perm_slot_t [PERM_SLOTS-1:0] row_perm_t;
  typedef row_perm_t [MB_MAX-1:0] bank_perm_t;
  typedef bank_perm_t [BANKS-1:0] bank_perm_array_t;

  // DEM fields of a bank that travel with it; the settings and masks stay in the code store
  typedef struct packed {
    logic [NX_W-1:0] nx;
    erasure_source_t source;
    lane_mask_t commit_mask;
    logic [MB_MAX-1:0][PERM_SLOTS-1:0] perm_enable;
  } dem_cfg_t;

  // column view: the checks of each DEM column in block-rows below MB, derived by the commit check
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [LANE_W-1:0] lane;
  } dem_edge_t;

  typedef dem_edge_t [COL_WEIGHT_MAX-1:0] dem_column_view_t;
  typedef dem_column_view_t [Z_MAX-1:0] bank_view_t;
  typedef bank_view_t [BANKS-1:0] bank_view_array_t;

  // flag words of one window buffer, word t*FB + f from flag beat f of window round t
  typedef lane_mask_t [FW_MAX-1:0] flag_words_t;

  typedef struct packed {
    geometry_t geometry;
    sliding_cfg_t sliding;
    osd_cfg_t osd;
    erasure_cfg_t erasure;
    dem_cfg_t dem;
    row_slots_t [MB_MAX-1:0] rows;
    logic [NORM_W-1:0] norm;
    logic [ITER_W-1:0] iter_cap;
    logic [LOGICAL_CNT_W-1:0] logicals;
    logic [CONF_W-1:0] threshold;
    logic [OUTCOME_W-1:0] check_mask;
    logic [OUTCOME_W-1:0][OUTCOME_W-1:0] outcome_map;
    logic [CYCLES_W-1:0] deadline;
  } bank_cfg_t;

  typedef bank_cfg_t [BANKS-1:0] bank_cfg_array_t;

  // commit validation failures, one bit per rule
  localparam int unsigned CERR_W = 14;
  localparam int unsigned CERR_GEOMETRY = 0;
  localparam int unsigned CERR_FRAMING = 1;
  localparam int unsigned CERR_SLOT_COL = 2;
  localparam int unsigned CERR_SLOT_DUP = 3;
  localparam int unsigned CERR_SHIFT = 4;
  localparam int unsigned CERR_COL_WEIGHT = 5;
  localparam int unsigned CERR_ITER_CAP = 6;
  localparam int unsigned CERR_DECODE = 7;
  localparam int unsigned CERR_SLIDING = 8;
  localparam int unsigned CERR_OSD = 9;
  localparam int unsigned CERR_ERASURE = 10;
  localparam int unsigned CERR_DEM_CONNECT = 11;
  localparam int unsigned CERR_DEM_WEIGHT = 12;
  localparam int unsigned CERR_DEM_SLIDING = 13;

  // apb to code store
  typedef struct packed {
    logic valid;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } cfg_req_t;

  typedef struct packed {
    logic done;
    logic error;
    logic [APB_DATA_W-1:0] rdata;
  } cfg_rsp_t;

  typedef struct packed {
    logic configured;
    logic busy;
    logic active_bank;
    logic commit_done;
    logic commit_error;
    logic [CERR_W-1:0] error_code;
  } store_status_t;

  // job binding and release, one per job
  typedef struct packed {
    logic valid;
    logic bank;
  } bank_event_t;

  typedef struct packed {
    logic valid;
    logic window;
  } window_event_t;

  typedef struct packed {
    logic valid;
    logic window;
    logic bank;
  } close_event_t;

  // table reads, data one cycle after the request
  typedef struct packed {
    logic valid;
    logic bank;
    logic [COL_W-1:0] col;
  } table_req_t;

  // registered flop-field write
  typedef struct packed {
    logic valid;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W/8-1:0] strb;
  } cfg_write_t;

  // shadow bank after a field write
  typedef struct packed {
    logic valid;
    bank_cfg_t cfg;
  } bank_write_t;

  // table row access over apb
  typedef struct packed {
    logic valid;
    logic write;
    logic [TABLE_ADDR_W-1:0] addr;
    logic [LLR_ROW_W-1:0] wdata;
    logic [LLR_ROW_W-1:0] wmask;
  } llr_access_t;

  typedef struct packed {
    logic valid;
    logic write;
    logic [TABLE_ADDR_W-1:0] addr;
    logic [SUPPORT_ROW_W-1:0] wdata;
    logic [SUPPORT_ROW_W-1:0] wmask;
  } support_access_t;

  // window hand-off from ingest to the core
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [OUTCOME_W-1:0] outcome;
    logic bank;
    logic window;
    logic frame_error;
    logic zero_syndrome;
    logic middle;
  } job_desc_t;

  // carry of a middle window into block-row row of the next window's buffer
  typedef struct packed {
    logic valid;
    logic window;
    logic [ROW_W-1:0] row;
    lane_mask_t data;
  } carry_write_t;

  // result token from the core to the decision unit
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [OUTCOME_W-1:0] outcome;
    logic bank;
    logic window;
    job_status_e status;
    logic converged;
    logic [ITER_W-1:0] iterations;
    logic [CONF_W-1:0] confidence;
    logic [CORRECTION_W-1:0] correction;
    logic osd;
    logic [OSD_COST_W-1:0] osd_cost;
    logic [ERASED_W-1:0] erased;
  } core_token_t;

  // confidence pass
  typedef struct packed {
    logic valid;
    logic bank;
    logic [NB_W-1:0] nb;
    logic [Z_W-1:0] z;
    logic [LOGICAL_CNT_W-1:0] logicals;
    logic [NB_MAX-1:0] col_mask;
    logic dem;
    lane_mask_t dem_mask;
  } conf_start_t;

  typedef struct packed {
    logic valid;
    logic [CONF_W-1:0] confidence;
    logic [CORRECTION_W-1:0] correction;
  } conf_result_t;

  // decision beat on m_axis tdata, lsb first: tag, accept, converged, status,
  // iterations, confidence, correction, corrected outcome, osd, erased
  typedef struct packed {
    logic [4:0] reserved;
    logic erased;
    logic osd;
    logic [OUTCOME_W-1:0] corrected;
    logic [CORRECTION_W-1:0] correction;
    logic [CONF_W-1:0] confidence;
    logic [5:0] iterations;
    logic [1:0] status;
    logic converged;
    logic accept;
    logic [TAG_W-1:0] tag;
  } decision_beat_t;

  // decision leaving on m_axis, with its erased-count bin min(count, 15)
  typedef struct packed {
    logic valid;
    logic hist_eligible;
    logic osd_hist_eligible;
    logic erased_hist_eligible;
    logic limit_reject;
    logic [$clog2(ERASED_HIST_BINS)-1:0] erased_bin;
    logic [OSD_COST_W-1:0] osd_cost;
    decision_beat_t beat;
  } stats_event_t;

  // ends of osd passes, from the core
  typedef struct packed {
    logic run;
    logic solved;
  } osd_event_t;

  typedef struct packed {
    logic frame_error;
    logic tag_gap;
    logic overrun;
    logic busy;
  } ingest_event_t;

  typedef struct packed {
    logic [ERASED_HIST_BINS-1:0][31:0] erased_hist;
    logic [31:0] limit_rejects;
    logic [31:0] erased_accepts;
    logic [31:0] erased_decisions;
    logic [HIST_BINS-1:0][31:0] osd_cost_hist;
    logic [HIST_BINS-1:0][31:0] osd_conf_hist;
    logic [31:0] osd_accepts;
    logic [31:0] osd_solved;
    logic [31:0] osd_runs;
    logic [HIST_BINS-1:0][31:0] hist;
    logic [31:0] overruns;
    logic [31:0] windows;
    logic [31:0] tag_gaps;
    logic [31:0] timeouts;
    logic [31:0] frame_errors;
    logic [31:0] converged;
    logic [31:0] accepts;
    logic [31:0] decisions;
  } stats_snapshot_t;

  // check state of one check: normalized minima, index of min1, message signs
  typedef struct packed {
    logic [SLOTS-1:0]  signs;
    logic [SLOT_W-1:0] index;
    logic [MAG_W-1:0]  min2;
    logic [MAG_W-1:0]  min1;
  } check_state_t;

  typedef check_state_t [Z_MAX-1:0] layer_state_t;

  // osd pass of one frame, started once both the confidence pass and the check-only sweep have ended
  typedef struct packed {
    logic valid;
    logic bank;
    logic [MB_W-1:0] mb;
    logic [NB_W-1:0] nb;
    logic [Z_W-1:0] z;
    logic [OSD_K_W-1:0] k;
    logic [OSD_ORDER_W-1:0] order;
    logic [NB_MAX-1:0] col_mask;
    logic dem;
    lane_mask_t dem_mask;
  } osd_start_t;

  typedef struct packed {
    logic valid;
    logic solved;
    logic [OSD_COST_W-1:0] cost;
    logic [CORRECTION_W-1:0] correction;
  } osd_result_t;

  // elimination result for the sweep, held until the next start
  typedef struct packed {
    logic valid;
    logic solved;
    logic [K_MAX-1:0] x0;
    logic [OSD_ORDER_MAX-1:0][K_MAX-1:0] dep;
    logic [OSD_ORDER_MAX-1:0] dep_valid;
  } osd_elim_result_t;

  // column of one list position, from the column builder to the elimination
  typedef struct packed {
    logic valid;
    window_syndrome_t column;
  } osd_column_t;

  // record of one list position, from the column builder to the sweep
  typedef struct packed {
    logic [OSD_KEY_W-1:0] key;
    logic [LOGICALS-1:0]  logical;
  } osd_record_t;

  // selection keys and the threshold search
  typedef logic [OSD_KEY_W-1:0] osd_key_t;

  typedef struct packed {osd_key_t [Z_MAX-1:0] lane;} osd_word_keys_t;

  // keys held in the record buffer between the two walks
  typedef struct packed {
    logic [OSD_COUNT_W-1:0] count;
    osd_key_t [K_MAX-1:0]   slot;
  } osd_key_store_t;

  // store update of a tapped word: the keys that stay, moved down, and the counts before and after it
  typedef struct packed {
    logic valid;
    logic [OSD_COUNT_W-1:0] kept;
    logic [OSD_COUNT_W-1:0] total;
    osd_key_t [K_MAX-1:0] kept_key;
  } osd_store_update_t;

  // threshold key t*, whose top bit admits every key, and the ties admitted at it
  typedef struct packed {
    logic [OSD_KEY_W:0] key;
    logic [OSD_K_W-1:0] ties;
  } osd_threshold_t;

  // one candidate in list order, logical bits already limited to the column mask
  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [LANE_W-1:0] lane;
    logic [OSD_KEY_W-1:0] key;
    logic [LOGICALS-1:0] logical;
  } osd_cand_t;

  // list positions 8g to 8g+7, from selection to the column builder
  typedef struct packed {
    logic valid;
    logic [OSD_GROUP-1:0] cand_valid;
    osd_cand_t [OSD_GROUP-1:0] cand;
  } osd_group_t;

  // decoder core: job state and the interfaces between its units
  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_INIT,
    CORE_DECODE,
    CORE_FINISH,
    CORE_DRAIN,
    CORE_TOKEN,
    CORE_OSD
  } core_state_e;

  // job held from its descriptor to its token
  typedef struct packed {
    job_desc_t  desc;
    bank_cfg_t  cfg;
    lane_mask_t lane_valid;
  } core_job_t;

  // events and states of the job state machine
  typedef struct packed {
    logic load;
    logic start;
    logic expired;
    logic cancel;
    logic stop;
    logic cap;
    logic sweep;
    logic osd_take;
    logic init;
    logic drain;
    logic osd;
  } core_step_t;

  // verdict of the convergence unit on an iteration or the check-only sweep
  typedef struct packed {
    logic valid;
    logic converged;
    logic sweep;
    logic [ITER_W-1:0] iter;
  } core_verdict_t;

  typedef struct packed {
    logic done;
    logic zero_window;
    logic [ERASED_W-1:0] erased;
  } core_init_t;

  // posterior write of the initialization and the fill
  typedef struct packed {
    logic valid;
    logic [COL_W-1:0] col;
    post_word_t word;
  } post_init_t;

  // post-processor result of the window in the core
  typedef struct packed {
    logic done;
    logic solved;
    logic [OSD_COST_W-1:0] cost;
    logic [CORRECTION_W-1:0] correction;
  } core_osd_window_t;

endpackage
