module imb_store_fields
  import imb_pkg::*;
(
    // read decode
    input  logic [APB_ADDR_W-1:0] access_fields_addr_i,
    output logic                  fields_access_flop_o,
    output logic [APB_DATA_W-1:0] fields_access_rdata_o,

    // shadow write
    input  cfg_write_t  access_fields_write_i,
    input  bank_cfg_t   banks_fields_shadow_cfg_i,
    output bank_write_t fields_banks_write_o,

    // permutation slots of the shadow bank
    input  bank_perm_t                              banks_fields_shadow_perm_i,
    output logic       [MB_MAX-1:0][PERM_SLOTS-1:0] fields_banks_perm_write_o,
    output bank_perm_t                              fields_banks_perm_o
);

  localparam int unsigned OUTCOME_ROW_W = 4;
  localparam int unsigned SLOT_ROW_W = 3;
  localparam int unsigned SLOT_INDEX_W = 4;
  localparam int unsigned SOURCE_COL_W = 5;
  localparam int unsigned SOURCE_REGS = 24;
  localparam int unsigned PERM_ROW_W = 3;
  localparam int unsigned PERM_WORD_W = 4;
  localparam int unsigned MASK_WORDS = 2;
  localparam int unsigned SETTING_WORDS = 11;
  localparam int unsigned PERM_MASK_WORD = 1;
  localparam int unsigned PERM_SETTING_WORD = PERM_MASK_WORD + MASK_WORDS;
  localparam int unsigned PERM_WORDS = PERM_SETTING_WORD + SETTING_WORDS;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DEM_COMMIT_MASK_HIGH = REG_CFG_DEM_COMMIT_MASK + 14'h4;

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
    logic [24:0] reserved;
    logic [6:0]  nx;
  } dem_reg_t;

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
    dem_reg_t         dem;
    outcome_reg_t     outcome;
    slot_reg_t        slot;
  } cfg_reg_t;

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
    logic                     dem;
    logic                     dem_source;
    logic                     dem_commit;
    logic                     dem_commit_high;
    logic                     perm;
    logic [PERM_ROW_W-1:0]    perm_row;
    logic                     perm_slot;
    logic [PERM_WORD_W-1:0]   perm_word;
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
    field.dem = (addr == REG_CFG_DEM);
    field.dem_source = (addr == REG_CFG_DEM_SOURCE);
    field.dem_commit_high = (addr == REG_CFG_DEM_COMMIT_MASK_HIGH);
    field.dem_commit = (addr == REG_CFG_DEM_COMMIT_MASK) || field.dem_commit_high;
    field.perm_row = addr[9:7];
    field.perm_slot = addr[6];
    field.perm_word = addr[5:2];
    field.perm = (addr[APB_ADDR_W-1:10] == REG_CFG_PERM_BASE[APB_ADDR_W-1:10])
                 && (int'(field.perm_row) < int'(MB_MAX));
    return field;
  endfunction

  function automatic logic [APB_DATA_W-1:0] lane_word(lane_mask_t lanes, logic high);
    logic [MASK_WORDS*APB_DATA_W-1:0] padded;
    padded = (MASK_WORDS * APB_DATA_W)'(lanes);
    return high ? padded[APB_DATA_W+:APB_DATA_W] : padded[0+:APB_DATA_W];
  endfunction

  function automatic lane_mask_t lane_word_merge(lane_mask_t lanes, logic high,
                                                 logic [APB_DATA_W-1:0] data);
    lane_mask_t merged;
    merged = lanes;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      if ((lane / APB_DATA_W) == int'(high)) begin
        merged[lane] = data[lane%APB_DATA_W];
      end
    end
    return merged;
  endfunction

  function automatic logic [PERM_SETTING_W-1:0] setting_word_merge(
      logic [PERM_SETTING_W-1:0] setting, logic [PERM_WORD_W-1:0] word,
      logic [APB_DATA_W-1:0] data);
    logic [PERM_SETTING_W-1:0] merged;
    merged = setting;
    for (int index = 0; index < PERM_SETTING_W; index++) begin
      if (int'(word) == PERM_SETTING_WORD + index / APB_DATA_W) begin
        merged[index] = data[index%APB_DATA_W];
      end
    end
    return merged;
  endfunction

  // the words of a permutation slot: enable, two mask words, then the setting words
  function automatic logic [PERM_WORDS-1:0][APB_DATA_W-1:0] perm_words(perm_slot_t slot,
                                                                       logic enable);
    logic [PERM_WORDS-1:0][APB_DATA_W-1:0] words;
    words = '0;
    words[0][0] = enable;
    for (int half = 0; half < MASK_WORDS; half++) begin
      words[PERM_MASK_WORD+half] = lane_word(slot.mask, 1'(half));
    end
    for (int index = 0; index < PERM_SETTING_W; index++) begin
      words[PERM_SETTING_WORD+index/APB_DATA_W][index%APB_DATA_W] = slot.setting[index];
    end
    return words;
  endfunction

  // Slots and sources are picked by index compare, as slots 12 to 15, rows past MB_MAX and
  // sources past NB_MAX have no flops.
  // The fields are disjoint, so the image is an and-or of the selected words, which keeps
  // the read from the APB address shallow.
  function automatic logic [APB_DATA_W-1:0] field_image(bank_cfg_t cfg, bank_perm_t perm,
                                                        cfg_field_t field);
    geometry_reg_t                                     geometry_reg;
    decode_reg_t                                       decode_reg;
    threshold_reg_t                                    threshold_reg;
    deadline_reg_t                                     deadline_reg;
    sliding_reg_t                                      sliding_reg;
    commit_mask_reg_t                                  commit_mask_reg;
    osd_reg_t                                          osd_reg;
    osd_limits_reg_t                                   osd_limits_reg;
    erasure_reg_t                                      erasure_reg;
    source_reg_t                                       erasure_source_reg;
    outcome_reg_t                                      outcome_reg;
    slot_reg_t                                         slot_reg;
    dem_reg_t                                          dem_reg;
    source_reg_t                                       dem_source_reg;
    logic             [APB_DATA_W-1:0]                 dem_commit_reg;
    logic             [APB_DATA_W-1:0]                 perm_reg;
    slot_t                                             slot_selected;
    erasure_source_t                                   source_selected;
    logic             [PERM_WORDS-1:0][APB_DATA_W-1:0] perm_image;
    logic             [APB_DATA_W-1:0]                 perm_word_reg;

    slot_selected = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((int'(field.slot_row) == row) && (int'(field.slot_index) == slot)) begin
          slot_selected = slot_selected | cfg.rows[row][slot];
        end
      end
    end

    // permutation slot words, picked by word and then by slot
    perm_reg = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < PERM_SLOTS; slot++) begin
        perm_image = perm_words(perm[row][slot], cfg.dem.perm_enable[row][slot]);
        perm_word_reg = '0;
        for (int word = 0; word < PERM_WORDS; word++) begin
          perm_word_reg = perm_word_reg
                          | ({APB_DATA_W{int'(field.perm_word) == word}} & perm_image[word]);
        end
        perm_reg = perm_reg | ({APB_DATA_W{(int'(field.perm_row) == row)
                                           && (int'(field.perm_slot) == slot)}} & perm_word_reg);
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

    dem_reg = '0;
    dem_reg.nx = 7'(cfg.dem.nx);

    dem_source_reg = '0;
    dem_source_reg.enable = cfg.dem.source.enable;
    dem_source_reg.word = 5'(cfg.dem.source.word);

    dem_commit_reg = lane_word(cfg.dem.commit_mask, field.dem_commit_high);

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
           | ({APB_DATA_W{field.slot}} & slot_reg)
           | ({APB_DATA_W{field.dem}} & dem_reg)
           | ({APB_DATA_W{field.dem_source}} & dem_source_reg)
           | ({APB_DATA_W{field.dem_commit}} & dem_commit_reg)
           | ({APB_DATA_W{field.perm}} & perm_reg);
  endfunction

  function automatic logic [APB_DATA_W-1:0] strobe_mask(logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] mask;
    for (int index = 0; index < APB_DATA_W / 8; index++) begin
      mask[8*index+:8] = {8{strb[index]}};
    end
    return mask;
  endfunction

  bank_cfg_t                   shadow_cfg_written;
  cfg_field_t                  req_field;
  logic                        is_geometry;
  logic                        is_decode;
  logic                        is_threshold;
  logic                        is_deadline;
  logic                        is_sliding;
  logic                        is_commit_mask;
  logic                        is_osd;
  logic                        is_osd_limits;
  logic                        is_erasure;
  logic                        is_erasure_source;
  logic                        is_outcome;
  logic                        is_slot;
  logic                        is_dem;
  logic                        is_flop;
  cfg_field_t                  write_field;
  logic       [APB_DATA_W-1:0] byte_mask;
  logic       [APB_DATA_W-1:0] write_image;
  logic       [APB_DATA_W-1:0] cfg_merged;

  // request decode
  assign req_field = field_decode(access_fields_addr_i);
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
  assign is_dem = req_field.dem || req_field.dem_source || req_field.dem_commit || req_field.perm;
  assign is_flop = is_geometry || is_decode || is_threshold || is_deadline || is_sliding
                   || is_erasure || is_erasure_source
                   || is_commit_mask || is_osd || is_osd_limits || is_outcome || is_slot || is_dem;

  // read image of the shadow bank
  assign fields_access_flop_o = is_flop;
  assign fields_access_rdata_o = field_image(
      banks_fields_shadow_cfg_i, banks_fields_shadow_perm_i, req_field
  );

  // field write into the shadow bank
  assign write_field = field_decode(access_fields_write_i.addr);
  assign write_image = field_image(
      banks_fields_shadow_cfg_i, banks_fields_shadow_perm_i, write_field
  );
  assign byte_mask = strobe_mask(access_fields_write_i.strb);
  assign cfg_merged = (write_image & ~byte_mask) | (access_fields_write_i.data & byte_mask);

  always_comb begin
    cfg_reg_t merged;
    merged = cfg_merged;

    shadow_cfg_written = banks_fields_shadow_cfg_i;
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
    if (write_field.dem) begin
      shadow_cfg_written.dem.nx = NX_W'(merged.dem.nx);
    end
    if (write_field.dem_source) begin
      shadow_cfg_written.dem.source.enable = merged.erasure_source.enable;
      shadow_cfg_written.dem.source.word   = FLAG_W'(merged.erasure_source.word);
    end
    if (write_field.dem_commit) begin
      shadow_cfg_written.dem.commit_mask = lane_word_merge(
          banks_fields_shadow_cfg_i.dem.commit_mask, write_field.dem_commit_high, cfg_merged);
    end
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < PERM_SLOTS; slot++) begin
        if (write_field.perm && (int'(write_field.perm_row) == row)
            && (int'(write_field.perm_slot) == slot) && (write_field.perm_word == '0)) begin
          shadow_cfg_written.dem.perm_enable[row][slot] = merged[0];
        end
      end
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

  // mask and setting words of a permutation slot
  always_comb begin
    fields_banks_perm_o = banks_fields_shadow_perm_i;
    fields_banks_perm_write_o = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < PERM_SLOTS; slot++) begin
        if (write_field.perm && (int'(write_field.perm_row) == row)
            && (int'(write_field.perm_slot) == slot)) begin
          fields_banks_perm_write_o[row][slot] =
              access_fields_write_i.valid && (write_field.perm_word != '0)
              && (int'(write_field.perm_word) < PERM_SETTING_WORD + SETTING_WORDS);
          fields_banks_perm_o[row][slot].setting = setting_word_merge(
              banks_fields_shadow_perm_i[row][slot].setting, write_field.perm_word, cfg_merged);
          if (int'(write_field.perm_word) < PERM_SETTING_WORD) begin
            fields_banks_perm_o[row][slot].mask = lane_word_merge(
              banks_fields_shadow_perm_i[row][slot].mask,
              (int'(write_field.perm_word) == PERM_MASK_WORD + 1),
              cfg_merged
            );
          end
        end
      end
    end
  end

  assign fields_banks_write_o.valid = access_fields_write_i.valid;
  assign fields_banks_write_o.cfg   = shadow_cfg_written;

endmodule
