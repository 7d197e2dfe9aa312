module imb_code_store
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration access and commit
    input  cfg_req_t      regfile_store_cfg_req_i,
    output cfg_rsp_t      store_regfile_cfg_rsp_o,
    input  logic          regfile_store_commit_i,
    output store_status_t store_regfile_status_o,

    // banks
    output bank_cfg_array_t                           store_cfg_o,
    output logic                                      store_active_bank_o,
    output logic                                      store_configured_o,
    output logic            [BANKS-1:0][CYCLES_W-1:0] store_job_cycles_o,

    // jobs in flight per bank
    input bank_event_t ingest_store_bind_i,
    input bank_event_t decision_store_release_i,

    // table reads
    input  table_req_t                     core_store_llr_req_i,
    output logic       [    LLR_ROW_W-1:0] store_core_llr_rdata_o,
    input  table_req_t                     conf_store_support_req_i,
    output logic       [SUPPORT_ROW_W-1:0] store_conf_support_rdata_o
);

  localparam int unsigned JOB_COUNT_W = $clog2(WINDOWS + 1) + 1;
  localparam int unsigned LLR_LANES_PER_WORD = APB_DATA_W / LLR_W;
  localparam int unsigned LLR_WORDS = (Z_MAX + LLR_LANES_PER_WORD - 1) / LLR_LANES_PER_WORD;
  localparam int unsigned SUPPORT_HALVES = (Z_MAX + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned OUTCOME_ROW_W = 4;
  localparam int unsigned SLOT_ROW_W = 3;
  localparam int unsigned SLOT_INDEX_W = 4;
  localparam int unsigned TABLE_COL_W = 6;
  localparam int unsigned LLR_WORD_W = 4;
  localparam int unsigned LOGICAL_W = 4;
  localparam int unsigned JOB_TERM_W = ITER_W + MB_W + 1;
  localparam int unsigned OSD_GROUP_SHIFT = $clog2(OSD_GROUP);
  localparam int unsigned SOURCE_COL_W = 5;
  localparam int unsigned SOURCE_REGS = 24;

  // register images
  typedef struct packed {
    logic [7:0] reserved;
    logic [3:0] beats_per_round;
    logic [3:0] rounds;
    logic [6:0] z;
    logic [4:0] nb;
    logic [3:0] mb;
  } geometry_reg_t;

  typedef struct packed {
    logic [10:0] reserved_high;
    logic [4:0]  logicals;
    logic [1:0]  reserved_mid;
    logic [5:0]  iter_cap;
    logic [2:0]  reserved_low;
    logic [4:0]  norm;
  } decode_reg_t;

  typedef struct packed {
    logic [15:0] check_mask;
    logic [8:0]  reserved;
    logic [6:0]  threshold;
  } threshold_reg_t;

  typedef struct packed {
    logic [19:0] reserved;
    logic [11:0] deadline;
  } deadline_reg_t;

  typedef struct packed {
    logic [23:0] reserved_high;
    logic [3:0]  commit_rounds;
    logic [2:0]  reserved_low;
    logic        enable;
  } sliding_reg_t;

  typedef struct packed {
    logic [7:0]  reserved;
    logic [23:0] mask;
  } commit_mask_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] flips;
  } outcome_reg_t;

  typedef struct packed {
    logic [12:0] reserved_high;
    logic [2:0]  order;
    logic [1:0]  reserved_mid;
    logic [5:0]  k;
    logic [5:0]  reserved_low;
    logic        accept;
    logic        enable;
  } osd_reg_t;

  typedef struct packed {
    logic [2:0]  reserved_high;
    logic [12:0] cost_limit;
    logic [8:0]  reserved_low;
    logic [6:0]  threshold;
  } osd_limits_reg_t;

  typedef struct packed {
    logic [15:0] limit;
    logic        reserved_high;
    logic [6:0]  prior;
    logic [2:0]  bin_shift;
    logic [4:0]  flag_beats;
  } erasure_reg_t;

  typedef struct packed {
    logic [18:0] reserved_high;
    logic [4:0]  word;
    logic [6:0]  reserved_low;
    logic        enable;
  } source_reg_t;

  typedef struct packed {
    logic [14:0] reserved_high;
    logic        valid;
    logic [2:0]  reserved_mid;
    logic [4:0]  col;
    logic [1:0]  reserved_low;
    logic [5:0]  shift;
  } slot_reg_t;

  typedef union packed {
    geometry_reg_t    geometry;
    decode_reg_t      decode;
    threshold_reg_t   threshold;
    deadline_reg_t    deadline;
    sliding_reg_t     sliding;
    commit_mask_reg_t commit_mask;
    osd_reg_t         osd;
    osd_limits_reg_t  osd_limits;
    erasure_reg_t     erasure;
    source_reg_t      erasure_source;
    outcome_reg_t     outcome;
    slot_reg_t        slot;
  } cfg_reg_t;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_CHECK,
    COMMIT_DRAIN,
    COMMIT_COPY
  } commit_state_e;

  typedef struct packed {
    logic                     geometry;
    logic                     decode;
    logic                     threshold;
    logic                     deadline;
    logic                     sliding;
    logic                     commit_mask;
    logic                     osd;
    logic                     osd_limits;
    logic                     erasure;
    logic                     erasure_source;
    logic                     outcome;
    logic                     slot;
    logic [SOURCE_COL_W-1:0]  source_col;
    logic [OUTCOME_ROW_W-1:0] outcome_row;
    logic [SLOT_ROW_W-1:0]    slot_row;
    logic [SLOT_INDEX_W-1:0]  slot_index;
  } cfg_field_t;

  function automatic cfg_field_t field_decode(logic [APB_ADDR_W-1:0] addr);
    cfg_field_t field;
    field.outcome_row = addr[5:2];
    field.slot_row = addr[8:6];
    field.slot_index = addr[5:2];
    field.source_col = addr[6:2];
    field.geometry = (addr == REG_CFG_GEOMETRY);
    field.decode = (addr == REG_CFG_DECODE);
    field.threshold = (addr == REG_CFG_THRESHOLD);
    field.deadline = (addr == REG_CFG_DEADLINE);
    field.sliding = (addr == REG_CFG_SLIDING);
    field.commit_mask = (addr == REG_CFG_COMMIT_MASK);
    field.osd = (addr == REG_CFG_OSD);
    field.osd_limits = (addr == REG_CFG_OSD_LIMITS);
    field.erasure = (addr == REG_CFG_ERASURE);
    field.erasure_source = (addr[APB_ADDR_W-1:7] == REG_CFG_ERASURE_SOURCE_BASE[APB_ADDR_W-1:7])
                           && (int'(field.source_col) < int'(SOURCE_REGS));
    field.outcome = (addr[APB_ADDR_W-1:6] == REG_CFG_OUTCOME_MAP[APB_ADDR_W-1:6]);
    field.slot = (addr[APB_ADDR_W-1:9] == REG_CFG_SLOT_BASE[APB_ADDR_W-1:9])
                 && (int'(field.slot_row) < int'(MB_MAX));
    return field;
  endfunction

  // Slots and sources are picked by index compare, as slots 12 to 15, rows past MB_MAX and
  // sources past NB_MAX have no flops.
  // The fields are disjoint, so the image is an and-or of the selected words, which keeps
  // the read from the APB address shallow.
  function automatic logic [APB_DATA_W-1:0] field_image(bank_cfg_t cfg, cfg_field_t field);
    geometry_reg_t    geometry_reg;
    decode_reg_t      decode_reg;
    threshold_reg_t   threshold_reg;
    deadline_reg_t    deadline_reg;
    sliding_reg_t     sliding_reg;
    commit_mask_reg_t commit_mask_reg;
    osd_reg_t         osd_reg;
    osd_limits_reg_t  osd_limits_reg;
    erasure_reg_t     erasure_reg;
    source_reg_t      erasure_source_reg;
    outcome_reg_t     outcome_reg;
    slot_reg_t        slot_reg;
    slot_t            slot_selected;
    erasure_source_t  source_selected;

    slot_selected = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((int'(field.slot_row) == row) && (int'(field.slot_index) == slot)) begin
          slot_selected = slot_selected | cfg.rows[row][slot];
        end
      end
    end

    source_selected = '0;
    for (int col = 0; col < NB_MAX; col++) begin
      if (int'(field.source_col) == col) begin
        source_selected = source_selected | cfg.erasure.source[col];
      end
    end

    geometry_reg = '0;
    geometry_reg.mb = 4'(cfg.geometry.mb);
    geometry_reg.nb = 5'(cfg.geometry.nb);
    geometry_reg.z = 7'(cfg.geometry.z);
    geometry_reg.rounds = 4'(cfg.geometry.rounds);
    geometry_reg.beats_per_round = 4'(cfg.geometry.beats_per_round);

    decode_reg = '0;
    decode_reg.norm = 5'(cfg.norm);
    decode_reg.iter_cap = 6'(cfg.iter_cap);
    decode_reg.logicals = 5'(cfg.logicals);

    threshold_reg = '0;
    threshold_reg.threshold = 7'(cfg.threshold);
    threshold_reg.check_mask = 16'(cfg.check_mask);

    deadline_reg = '0;
    deadline_reg.deadline = 12'(cfg.deadline);

    sliding_reg = '0;
    sliding_reg.enable = cfg.sliding.enable;
    sliding_reg.commit_rounds = 4'(cfg.sliding.commit_rounds);

    commit_mask_reg = '0;
    commit_mask_reg.mask = 24'(cfg.sliding.commit_mask);

    osd_reg = '0;
    osd_reg.enable = cfg.osd.enable;
    osd_reg.accept = cfg.osd.accept;
    osd_reg.k = 6'(cfg.osd.k);
    osd_reg.order = 3'(cfg.osd.order);

    osd_limits_reg = '0;
    osd_limits_reg.threshold = 7'(cfg.osd.threshold);
    osd_limits_reg.cost_limit = 13'(cfg.osd.cost_limit);

    erasure_reg = '0;
    erasure_reg.flag_beats = 5'(cfg.erasure.flag_beats);
    erasure_reg.bin_shift = cfg.erasure.bin_shift;
    erasure_reg.prior = 7'(cfg.erasure.prior);
    erasure_reg.limit = 16'(cfg.erasure.limit);

    erasure_source_reg = '0;
    erasure_source_reg.enable = source_selected.enable;
    erasure_source_reg.word = 5'(source_selected.word);

    outcome_reg = '0;
    outcome_reg.flips = 16'(cfg.outcome_map[field.outcome_row]);

    slot_reg = '0;
    slot_reg.shift = 6'(slot_selected.shift);
    slot_reg.col = 5'(slot_selected.col);
    slot_reg.valid = slot_selected.valid;

    return ({APB_DATA_W{field.geometry}} & geometry_reg)
           | ({APB_DATA_W{field.decode}} & decode_reg)
           | ({APB_DATA_W{field.threshold}} & threshold_reg)
           | ({APB_DATA_W{field.deadline}} & deadline_reg)
           | ({APB_DATA_W{field.sliding}} & sliding_reg)
           | ({APB_DATA_W{field.commit_mask}} & commit_mask_reg)
           | ({APB_DATA_W{field.osd}} & osd_reg)
           | ({APB_DATA_W{field.osd_limits}} & osd_limits_reg)
           | ({APB_DATA_W{field.erasure}} & erasure_reg)
           | ({APB_DATA_W{field.erasure_source}} & erasure_source_reg)
           | ({APB_DATA_W{field.outcome}} & outcome_reg)
           | ({APB_DATA_W{field.slot}} & slot_reg);
  endfunction

  function automatic logic [APB_DATA_W-1:0] strobe_mask(logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] mask;
    for (int index = 0; index < APB_DATA_W / 8; index++) begin
      mask[8*index+:8] = {8{strb[index]}};
    end
    return mask;
  endfunction

  function automatic bank_cfg_t bank_reset_value();
    bank_cfg_t cfg;
    cfg = '0;
    cfg.norm = NORM_RESET;
    cfg.iter_cap = ITER_CAP_RESET;
    cfg.deadline = DEADLINE_RESET;
    cfg.osd.k = OSD_K_RESET;
    cfg.osd.order = OSD_ORDER_RESET;
    cfg.osd.cost_limit = OSD_COST_LIMIT_RESET;
    cfg.erasure.limit = ERASURE_LIMIT_RESET;
    for (int row = 0; row < OUTCOME_W; row++) begin
      cfg.outcome_map[row] = OUTCOME_W'(1) << row;
    end
    return cfg;
  endfunction

  function automatic logic [CYCLES_W-1:0] job_cycles(logic [MB_W-1:0] mb, logic [NB_W-1:0] nb,
                                                     logic [ITER_W-1:0] iter_cap);
    logic [        MB_W:0] issue_cycles;
    logic [JOB_TERM_W-1:0] iterations;
    issue_cycles = (int'(mb) > int'(PIPE_DEPTH)) ? {1'b0, mb} : (MB_W + 1)'(PIPE_DEPTH);
    iterations   = (JOB_TERM_W'(iter_cap) + JOB_TERM_W'(1)) * JOB_TERM_W'(issue_cycles);
    return CYCLES_W'(JOB_FIXED_CYCLES + 3 * PIPE_DEPTH) + CYCLES_W'({nb, 1'b0})
           + CYCLES_W'(iterations);
  endfunction

  // O(b) = OSD_FIXED_CYCLES + NB + K + 2*ceil(K/8)
  function automatic logic [CYCLES_W-1:0] osd_cycles(logic [NB_W-1:0] nb, logic [OSD_K_W-1:0] k);
    logic [OSD_K_W:0] groups;
    groups = ({1'b0, k} + (OSD_K_W + 1)'(OSD_GROUP - 1)) >> OSD_GROUP_SHIFT;
    return CYCLES_W'(OSD_FIXED_CYCLES) + CYCLES_W'(nb) + CYCLES_W'(k) + CYCLES_W'({groups, 1'b0});
  endfunction

  localparam bank_cfg_t BANK_CFG_RESET = bank_reset_value();
  localparam logic [CYCLES_W-1:0] JOB_CYCLES_RESET = job_cycles(
      BANK_CFG_RESET.geometry.mb, BANK_CFG_RESET.geometry.nb, BANK_CFG_RESET.iter_cap
  );

  // banks and commit state
  bank_cfg_array_t                                      cfg_q;
  logic            [        BANKS-1:0][   CYCLES_W-1:0] job_cycles_q;
  logic            [        BANKS-1:0][   CYCLES_W-1:0] decode_cycles;
  logic            [        BANKS-1:0][   CYCLES_W-1:0] osd_extra_cycles;
  logic            [        BANKS-1:0][   CYCLES_W-1:0] bound_sum;
  logic            [        BANKS-1:0]                  bound_carry;
  logic            [        BANKS-1:0][JOB_COUNT_W-1:0] job_count_q;
  commit_state_e                                        commit_state_q;
  logic                                                 active_bank_q;
  logic                                                 configured_q;
  logic                                                 commit_done_q;
  logic                                                 commit_error_q;
  logic            [       CERR_W-1:0]                  error_code_q;
  logic                                                 table_done_q;

  logic                                                 shadow_bank;
  bank_cfg_t                                            shadow_cfg;
  bank_cfg_t                                            shadow_cfg_written;
  logic                                                 commit_busy;
  logic                                                 commit_start;
  logic                                                 check_done;
  logic            [       CERR_W-1:0]                  check_error;
  logic                                                 commit_switch;
  logic                                                 drain_done;
  logic                                                 flop_copy;
  logic                                                 copy_done;
  logic            [        BANKS-1:0]                  bank_write_en;
  logic            [        BANKS-1:0]                  bank_written_q;
  logic            [        BANKS-1:0]                  bank_bind;
  logic            [        BANKS-1:0]                  bank_release;
  bank_cfg_t                                            bank_write_cfg;

  // register decode
  cfg_req_t                                             req;
  logic            [   APB_ADDR_W-1:0]                  req_addr;
  cfg_field_t                                           req_field;
  logic            [  TABLE_COL_W-1:0]                  llr_col;
  logic            [   LLR_WORD_W-1:0]                  llr_word;
  logic            [  TABLE_COL_W-1:0]                  support_col;
  logic            [    LOGICAL_W-1:0]                  support_logical;
  logic                                                 support_half;
  logic                                                 is_geometry;
  logic                                                 is_decode;
  logic                                                 is_threshold;
  logic                                                 is_deadline;
  logic                                                 is_sliding;
  logic                                                 is_commit_mask;
  logic                                                 is_osd;
  logic                                                 is_osd_limits;
  logic                                                 is_erasure;
  logic                                                 is_erasure_source;
  logic                                                 is_outcome;
  logic                                                 is_slot;
  logic                                                 is_llr;
  logic                                                 is_support;
  logic                                                 is_flop;
  logic                                                 is_table;
  logic                                                 is_mapped;
  logic                                                 write_refused;
  logic                                                 flop_write;
  logic                                                 flop_write_q;
  logic            [   APB_ADDR_W-1:0]                  write_addr_q;
  logic            [   APB_DATA_W-1:0]                  write_data_q;
  logic            [ APB_DATA_W/8-1:0]                  write_strb_q;
  cfg_field_t                                           write_field;
  logic            [   APB_DATA_W-1:0]                  byte_mask;
  logic            [   APB_DATA_W-1:0]                  cfg_image;
  logic            [   APB_DATA_W-1:0]                  write_image;
  logic            [   APB_DATA_W-1:0]                  cfg_merged;
  logic            [   APB_DATA_W-1:0]                  table_word;
  logic                                                 immediate_done;

  // tables
  logic                                                 table_access;
  logic            [ TABLE_ADDR_W-1:0]                  llr_access_addr;
  logic            [ TABLE_ADDR_W-1:0]                  support_access_addr;
  logic            [    LLR_ROW_W-1:0]                  llr_access_wdata;
  logic            [    LLR_ROW_W-1:0]                  llr_access_wmask;
  logic            [SUPPORT_ROW_W-1:0]                  support_access_wdata;
  logic            [SUPPORT_ROW_W-1:0]                  support_access_wmask;
  logic                                                 llr_grant;
  logic                                                 support_grant;
  logic                                                 llr_copy_busy;
  logic                                                 support_copy_busy;
  logic                                                 llr_ram_req;
  logic                                                 llr_ram_we;
  logic            [ TABLE_ADDR_W-1:0]                  llr_ram_addr;
  logic            [    LLR_ROW_W-1:0]                  llr_ram_wdata;
  logic            [    LLR_ROW_W-1:0]                  llr_ram_wmask;
  logic            [    LLR_ROW_W-1:0]                  llr_ram_rdata;
  logic                                                 support_ram_req;
  logic                                                 support_ram_we;
  logic            [ TABLE_ADDR_W-1:0]                  support_ram_addr;
  logic            [SUPPORT_ROW_W-1:0]                  support_ram_wdata;
  logic            [SUPPORT_ROW_W-1:0]                  support_ram_wmask;
  logic            [SUPPORT_ROW_W-1:0]                  support_ram_rdata;
  logic            [        Z_MAX-1:0]                  support_lanes;

  assign shadow_bank = !active_bank_q;
  assign shadow_cfg = cfg_q[shadow_bank];
  assign commit_busy = (commit_state_q != COMMIT_IDLE);

  // address fields
  assign req = regfile_store_cfg_req_i;
  assign req_addr = {req.addr[APB_ADDR_W-1:2], 2'b00};
  assign llr_col = req_addr[11:6];
  assign llr_word = req_addr[5:2];
  assign support_col = req_addr[12:7];
  assign support_logical = req_addr[6:3];
  assign support_half = req_addr[2];

  assign req_field = field_decode(req_addr);
  assign is_geometry = req_field.geometry;
  assign is_decode = req_field.decode;
  assign is_threshold = req_field.threshold;
  assign is_deadline = req_field.deadline;
  assign is_sliding = req_field.sliding;
  assign is_commit_mask = req_field.commit_mask;
  assign is_osd = req_field.osd;
  assign is_osd_limits = req_field.osd_limits;
  assign is_erasure = req_field.erasure;
  assign is_erasure_source = req_field.erasure_source;
  assign is_outcome = req_field.outcome;
  assign is_slot = req_field.slot;
  assign is_llr = (req_addr[APB_ADDR_W-1:12] == REG_CFG_LLR_BASE[APB_ADDR_W-1:12])
                  && (int'(llr_col) < int'(NB_MAX)) && (int'(llr_word) < int'(LLR_WORDS));
  assign is_support = (req_addr[APB_ADDR_W-1:13] == REG_CFG_SUPPORT_BASE[APB_ADDR_W-1:13])
                      && (int'(support_col) < int'(NB_MAX))
                      && (int'(support_half) < int'(SUPPORT_HALVES));
  assign is_flop = is_geometry || is_decode || is_threshold || is_deadline || is_sliding
                   || is_erasure || is_erasure_source
                   || is_commit_mask || is_osd || is_osd_limits || is_outcome || is_slot;
  assign is_table = is_llr || is_support;
  assign is_mapped = (req.addr[1:0] == 2'b00) && (is_flop || is_table);

  // Every configuration write while a commit is busy is refused, even one that would be ignored.
  assign write_refused = req.write && commit_busy;

  // read image of the shadow bank
  assign cfg_image = field_image(shadow_cfg, req_field);

  // A flop-field write is answered in its request cycle and lands in the shadow
  // bank one cycle later, which keeps the APB inputs off the bank write enables.
  // The next APB transfer and a commit pulse both come later, so they see it.
  assign flop_write = req.valid && is_mapped && is_flop && req.write && !commit_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flop_write_q <= 1'b0;
    end else begin
      flop_write_q <= flop_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      write_data_q <= '0;
      write_strb_q <= '0;
    end else if (flop_write) begin
      write_addr_q <= req_addr;
      write_data_q <= req.wdata;
      write_strb_q <= req.strb;
    end
  end

  // field write into the shadow bank
  assign write_field = field_decode(write_addr_q);
  assign write_image = field_image(shadow_cfg, write_field);
  assign byte_mask   = strobe_mask(write_strb_q);
  assign cfg_merged  = (write_image & ~byte_mask) | (write_data_q & byte_mask);

  always_comb begin
    cfg_reg_t merged;
    merged = cfg_merged;

    shadow_cfg_written = shadow_cfg;
    if (write_field.geometry) begin
      shadow_cfg_written.geometry.mb = MB_W'(merged.geometry.mb);
      shadow_cfg_written.geometry.nb = NB_W'(merged.geometry.nb);
      shadow_cfg_written.geometry.z = Z_W'(merged.geometry.z);
      shadow_cfg_written.geometry.rounds = MB_W'(merged.geometry.rounds);
      shadow_cfg_written.geometry.beats_per_round = MB_W'(merged.geometry.beats_per_round);
    end
    if (write_field.decode) begin
      shadow_cfg_written.norm = NORM_W'(merged.decode.norm);
      shadow_cfg_written.iter_cap = ITER_W'(merged.decode.iter_cap);
      shadow_cfg_written.logicals = LOGICAL_CNT_W'(merged.decode.logicals);
    end
    if (write_field.threshold) begin
      shadow_cfg_written.threshold  = CONF_W'(merged.threshold.threshold);
      shadow_cfg_written.check_mask = OUTCOME_W'(merged.threshold.check_mask);
    end
    if (write_field.deadline) begin
      shadow_cfg_written.deadline = CYCLES_W'(merged.deadline.deadline);
    end
    if (write_field.sliding) begin
      shadow_cfg_written.sliding.enable = merged.sliding.enable;
      shadow_cfg_written.sliding.commit_rounds = MB_W'(merged.sliding.commit_rounds);
    end
    if (write_field.commit_mask) begin
      shadow_cfg_written.sliding.commit_mask = NB_MAX'(merged.commit_mask.mask);
    end
    if (write_field.osd) begin
      shadow_cfg_written.osd.enable = merged.osd.enable;
      shadow_cfg_written.osd.accept = merged.osd.accept;
      shadow_cfg_written.osd.k = OSD_K_W'(merged.osd.k);
      shadow_cfg_written.osd.order = OSD_ORDER_W'(merged.osd.order);
    end
    if (write_field.osd_limits) begin
      shadow_cfg_written.osd.threshold  = CONF_W'(merged.osd_limits.threshold);
      shadow_cfg_written.osd.cost_limit = OSD_COST_W'(merged.osd_limits.cost_limit);
    end
    if (write_field.erasure) begin
      shadow_cfg_written.erasure.flag_beats = FB_W'(merged.erasure.flag_beats);
      shadow_cfg_written.erasure.bin_shift = merged.erasure.bin_shift;
      shadow_cfg_written.erasure.prior = QMAG_W'(merged.erasure.prior);
      shadow_cfg_written.erasure.limit = ERASED_W'(merged.erasure.limit);
    end
    for (int col = 0; col < NB_MAX; col++) begin
      if (write_field.erasure_source && (int'(write_field.source_col) == col)) begin
        shadow_cfg_written.erasure.source[col].enable = merged.erasure_source.enable;
        shadow_cfg_written.erasure.source[col].word   = FLAG_W'(merged.erasure_source.word);
      end
    end
    if (write_field.outcome) begin
      shadow_cfg_written.outcome_map[write_field.outcome_row] = OUTCOME_W'(merged.outcome.flips);
    end
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (write_field.slot && (int'(write_field.slot_row) == row)
            && (int'(write_field.slot_index) == slot)) begin
          shadow_cfg_written.rows[row][slot].shift = SHIFT_W'(merged.slot.shift);
          shadow_cfg_written.rows[row][slot].col   = COL_W'(merged.slot.col);
          shadow_cfg_written.rows[row][slot].valid = merged.slot.valid;
        end
      end
    end
  end

  // bank flops
  assign bank_write_cfg = flop_copy ? cfg_q[active_bank_q] : shadow_cfg_written;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_write_en[bank] = (BANK_W'(bank) == shadow_bank) && (flop_copy || flop_write_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[bank] <= BANK_CFG_RESET;
      end else if (bank_write_en[bank]) begin
        cfg_q[bank] <= bank_write_cfg;
      end
    end

    // The job time follows its bank a cycle late, which keeps the multiplier off the write path.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_written_q[bank] <= 1'b0;
      end else begin
        bank_written_q[bank] <= bank_write_en[bank];
      end
    end

    // job bound, with the OSD time added when the bank enables it, saturating
    assign decode_cycles[bank] = job_cycles(
        cfg_q[bank].geometry.mb, cfg_q[bank].geometry.nb, cfg_q[bank].iter_cap
    );
    assign osd_extra_cycles[bank] = {CYCLES_W{cfg_q[bank].osd.enable}} & osd_cycles(
        cfg_q[bank].geometry.nb, cfg_q[bank].osd.k
    );
    assign {bound_carry[bank], bound_sum[bank]} = {1'b0, decode_cycles[bank]}
                                                  + {1'b0, osd_extra_cycles[bank]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_cycles_q[bank] <= JOB_CYCLES_RESET;
      end else if (bank_written_q[bank]) begin
        job_cycles_q[bank] <= bound_sum[bank] | {CYCLES_W{bound_carry[bank]}};
      end
    end

    assign bank_bind[bank] = ingest_store_bind_i.valid
                             && (ingest_store_bind_i.bank == BANK_W'(bank));
    assign bank_release[bank] = decision_store_release_i.valid
                                && (decision_store_release_i.bank == BANK_W'(bank));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_count_q[bank] <= '0;
      end else if (bank_bind[bank] != bank_release[bank]) begin
        job_count_q[bank] <= bank_bind[bank] ? job_count_q[bank] + JOB_COUNT_W'(1)
                                             : job_count_q[bank] - JOB_COUNT_W'(1);
      end
    end
  end

  // commit sequence
  assign commit_start = regfile_store_commit_i && !commit_busy;
  assign commit_switch = (commit_state_q == COMMIT_CHECK) && check_done && (check_error == '0);
  assign drain_done = (commit_state_q == COMMIT_DRAIN) && (job_count_q[shadow_bank] == '0);
  assign flop_copy = drain_done;
  assign copy_done = (commit_state_q == COMMIT_COPY) && !llr_copy_busy && !support_copy_busy;

  imb_commit_check #(
      .ERROR_W(CERR_W)
  ) u_commit_check (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .store_check_start_i   (commit_start),
      .store_check_geometry_i(shadow_cfg.geometry),
      .store_check_rows_i    (shadow_cfg.rows),
      .store_check_norm_i    (shadow_cfg.norm),
      .store_check_iter_cap_i(shadow_cfg.iter_cap),
      .store_check_logicals_i(shadow_cfg.logicals),
      .store_check_sliding_i (shadow_cfg.sliding),
      .store_check_osd_i     (shadow_cfg.osd),
      .store_check_erasure_i (shadow_cfg.erasure),
      .check_store_done_o    (check_done),
      .check_store_error_o   (check_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= COMMIT_IDLE;
    end else begin
      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_start) begin
            commit_state_q <= COMMIT_CHECK;
          end
        end
        COMMIT_CHECK: begin
          if (check_done) begin
            commit_state_q <= commit_switch ? COMMIT_DRAIN : COMMIT_IDLE;
          end
        end
        COMMIT_DRAIN: begin
          if (drain_done) begin
            commit_state_q <= COMMIT_COPY;
          end
        end
        COMMIT_COPY: begin
          if (copy_done) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: begin
          commit_state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
      configured_q  <= 1'b0;
    end else if (commit_switch) begin
      active_bank_q <= shadow_bank;
      configured_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_code_q <= '0;
    end else if (commit_start) begin
      error_code_q <= '0;
    end else if ((commit_state_q == COMMIT_CHECK) && check_done) begin
      error_code_q <= check_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_q  <= 1'b0;
      commit_error_q <= 1'b0;
    end else begin
      commit_done_q  <= copy_done;
      commit_error_q <= (commit_state_q == COMMIT_CHECK) && check_done && !commit_switch;
    end
  end

  // table access words
  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      llr_access_wdata[LLR_W*lane+:LLR_W] = req.wdata[LLR_W*(lane%LLR_LANES_PER_WORD)+:LLR_W];
      llr_access_wmask[LLR_W*lane+:LLR_W] =
          {LLR_W{(int'(llr_word) == lane / LLR_LANES_PER_WORD)
                 && req.strb[lane%LLR_LANES_PER_WORD]}};
    end
  end

  always_comb begin
    for (int logical = 0; logical < LOGICALS; logical++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        support_access_wdata[logical*Z_MAX+lane] = req.wdata[lane%APB_DATA_W];
        support_access_wmask[logical*Z_MAX+lane] = (int'(support_logical) == logical)
            && (int'(support_half) == lane / APB_DATA_W) && req.strb[(lane%APB_DATA_W)/8];
      end
    end
  end

  assign llr_access_addr = {shadow_bank, TABLE_ROW_W'(llr_col)};
  assign support_access_addr = {shadow_bank, TABLE_ROW_W'(support_col)};
  assign table_access = req.valid && is_mapped && is_table && !write_refused && !table_done_q;

  imb_store_table #(
      .WIDTH(LLR_ROW_W)
  ) u_llr_table (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .datapath_table_req_i    (core_store_llr_req_i),
      .store_table_copy_start_i(flop_copy),
      .store_table_copy_bank_i (active_bank_q),
      .table_store_copy_busy_o (llr_copy_busy),
      .store_table_access_i    (table_access && is_llr),
      .store_table_write_i     (req.write),
      .store_table_addr_i      (llr_access_addr),
      .store_table_wdata_i     (llr_access_wdata),
      .store_table_wmask_i     (llr_access_wmask),
      .table_store_grant_o     (llr_grant),
      .table_ram_req_o         (llr_ram_req),
      .table_ram_we_o          (llr_ram_we),
      .table_ram_addr_o        (llr_ram_addr),
      .table_ram_wdata_o       (llr_ram_wdata),
      .table_ram_wmask_o       (llr_ram_wmask),
      .ram_table_rdata_i       (llr_ram_rdata)
  );

  imb_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(LLR_ROW_W)
  ) u_llr_ram (
      .clk_i  (clk_i),
      .req_i  (llr_ram_req),
      .we_i   (llr_ram_we),
      .addr_i (llr_ram_addr),
      .wdata_i(llr_ram_wdata),
      .wmask_i(llr_ram_wmask),
      .rdata_o(llr_ram_rdata)
  );

  imb_store_table #(
      .WIDTH(SUPPORT_ROW_W)
  ) u_support_table (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .datapath_table_req_i    (conf_store_support_req_i),
      .store_table_copy_start_i(flop_copy),
      .store_table_copy_bank_i (active_bank_q),
      .table_store_copy_busy_o (support_copy_busy),
      .store_table_access_i    (table_access && is_support),
      .store_table_write_i     (req.write),
      .store_table_addr_i      (support_access_addr),
      .store_table_wdata_i     (support_access_wdata),
      .store_table_wmask_i     (support_access_wmask),
      .table_store_grant_o     (support_grant),
      .table_ram_req_o         (support_ram_req),
      .table_ram_we_o          (support_ram_we),
      .table_ram_addr_o        (support_ram_addr),
      .table_ram_wdata_o       (support_ram_wdata),
      .table_ram_wmask_o       (support_ram_wmask),
      .ram_table_rdata_i       (support_ram_rdata)
  );

  imb_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(SUPPORT_ROW_W)
  ) u_support_ram (
      .clk_i  (clk_i),
      .req_i  (support_ram_req),
      .we_i   (support_ram_we),
      .addr_i (support_ram_addr),
      .wdata_i(support_ram_wdata),
      .wmask_i(support_ram_wmask),
      .rdata_o(support_ram_rdata)
  );

  // table access answers in the cycle after its RAM cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_done_q <= 1'b0;
    end else begin
      table_done_q <= llr_grant || support_grant;
    end
  end

  assign support_lanes = support_ram_rdata[int'(support_logical)*Z_MAX+:Z_MAX];

  always_comb begin
    table_word = '0;
    if (is_llr) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (int'(llr_word) == lane / LLR_LANES_PER_WORD) begin
          table_word[LLR_W*(lane%LLR_LANES_PER_WORD)+:LLR_W] = llr_ram_rdata[LLR_W*lane+:LLR_W];
        end
      end
    end else begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (int'(support_half) == lane / APB_DATA_W) begin
          table_word[lane%APB_DATA_W] = support_lanes[lane];
        end
      end
    end
  end

  // response
  assign immediate_done = req.valid && !table_done_q && (!is_mapped || !is_table || write_refused);

  // The flop-field read data is qualified by its address alone, as the register file
  // takes rdata only with done.
  always_comb begin
    store_regfile_cfg_rsp_o = '0;
    if (!table_done_q && !req.write && is_mapped && is_flop) begin
      store_regfile_cfg_rsp_o.rdata = cfg_image;
    end
    if (immediate_done) begin
      store_regfile_cfg_rsp_o.done  = 1'b1;
      store_regfile_cfg_rsp_o.error = !is_mapped || write_refused;
    end else if (table_done_q) begin
      store_regfile_cfg_rsp_o.done = 1'b1;
      if (!req.write) begin
        store_regfile_cfg_rsp_o.rdata = table_word;
      end
    end
  end

  // outputs
  assign store_cfg_o = cfg_q;
  assign store_active_bank_o = active_bank_q;
  assign store_configured_o = configured_q;
  assign store_job_cycles_o = job_cycles_q;
  assign store_core_llr_rdata_o = llr_ram_rdata;
  assign store_conf_support_rdata_o = support_ram_rdata;

  always_comb begin
    store_regfile_status_o = '0;
    store_regfile_status_o.configured = configured_q;
    store_regfile_status_o.busy = commit_busy;
    store_regfile_status_o.active_bank = active_bank_q;
    store_regfile_status_o.commit_done = commit_done_q;
    store_regfile_status_o.commit_error = commit_error_q;
    store_regfile_status_o.error_code = error_code_q;
  end

endmodule
