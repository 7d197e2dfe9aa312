module imb_formal_core
  import imb_pkg::*;
#(
    // 0 job order, 1 converged syndrome, 2 latency bound, 3 idle state, 4 initial posterior
    parameter int unsigned PROPERTY = 0,
    // 1 drives the fixed test code into both banks, 0 any valid constant bank
    parameter bit FIXED_CODE = 1'b1,
    parameter int unsigned CAP_LIMIT = 2,
    parameter bit READY_ALWAYS = 1'b0,
    // 1 adds the bounded progress check to the job order property
    parameter bit PROGRESS = 1'b1,
    parameter int unsigned TEST_Z = 3,
    // 1 starts the window alternation at either window
    parameter bit WINDOW_FIRST_FREE = 1'b0,
    // 1 lets a descriptor be a middle window, 0 ties the middle flag to 0
    parameter bit SLIDING = 1'b1,
    // 1 enables OSD (free enable with FIXED_CODE 0) and answers starts from a timed model
    parameter bit OSD = 1'b0,
    parameter int unsigned TEST_K = 5,
    // 1 assumes the idle rules, which the idle tasks prove in the same environment
    parameter bit IDLE_LEMMAS = 1'b0,
    // lifting size of every bank with FIXED_CODE 0, 0 for any
    parameter int unsigned BANK_Z = 0,
    // 1 drops the holds of data that only cut paths read (descriptor tag and
    // outcome, syndromes) and assumes rule 10 on the reset cycle's input only
    parameter bit DATA_CUT = 1'b0,
    // 1 gives both banks DEM columns: the DEM test code with FIXED_CODE 1,
    // any DEM fields, settings and masks under commit rules 10 to 13 with FIXED_CODE 0
    parameter bit DEM = 1'b0
) (
    input logic                                 clk_i,
    input bank_cfg_array_t                      free_cfg_i,
    input bank_perm_array_t                     free_perm_i,
    input job_desc_t                            ingest_core_desc_i,
    input logic                                 ingest_core_desc_valid_i,
    input window_syndrome_t [      WINDOWS-1:0] ingest_core_syndrome_i,
    input flag_words_t                          free_flags_i,
    input logic             [    LLR_ROW_W-1:0] store_core_llr_rdata_i,
    input logic             [SUPPORT_ROW_W-1:0] store_conf_support_rdata_i,
    input logic             [      WINDOWS-1:0] decision_core_expired_i,
    input logic                                 decision_core_token_ready_i,
    input logic                                 watch_choose_i,
    input logic                                 window_first_i,
    input logic             [        COL_W-1:0] free_osd_post_col_i,
    input osd_result_t                          free_osd_result_i,
    input window_syndrome_t                     free_osd_patch_i,
    input osd_event_t                           free_osd_event_i
);

  localparam int unsigned PROPERTY_ORDER = 0;
  localparam int unsigned PROPERTY_CONVERGED = 1;
  localparam int unsigned PROPERTY_LATENCY = 2;
  localparam int unsigned PROPERTY_IDLE = 3;
  localparam int unsigned PROPERTY_PRIOR = 4;
  localparam int unsigned HELD_W = 2;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned CARRY_COUNT_W = MB_W;
  localparam int unsigned OSD_AGE_W = 6;

  // The core sees a window two cycles after its ending beat is accepted at the
  // port (input slice, descriptor queue), so the window time is checked less these.
  localparam int unsigned HANDOFF_CYCLES = 2;

  // fixed test code: MB 2, NB 4 (NB 3 with DEM columns), one round of two beats
  localparam int unsigned TEST_MB = 2;
  localparam int unsigned TEST_NB = DEM ? 3 : 4;
  localparam logic [NB_MAX-1:0] TEST_COMMIT_MASK = DEM ? NB_MAX'('b0011) : NB_MAX'('b0111);
  localparam int unsigned TEST_NX = 3;
  // DEM columns with an edge in row 0: 0 and 2 at Z 2, 0 to 2 otherwise
  localparam lane_mask_t TEST_DEM_COMMIT_MASK = (TEST_Z == 2) ? Z_MAX'('b0101) : Z_MAX'('b0111);

  typedef logic [Z_MAX-1:0][BENES_LOG-1:0] perm_source_t;

  // pi of a setting, by the network of the interface specification: output lane i holds input lane pi(i)
  function automatic perm_source_t perm_source(logic [PERM_SETTING_W-1:0] setting);
    logic [BENES_N-1:0][BENES_LOG-1:0] lanes;
    logic [BENES_LOG-1:0] swap;
    int unsigned distance;
    int unsigned low;
    int unsigned high;
    for (int lane = 0; lane < BENES_N; lane++) begin
      lanes[lane] = BENES_LOG'(lane);
    end
    for (int stage = 0; stage < BENES_STAGES; stage++) begin
      distance = (stage < 2 * BENES_LOG - 2 - stage) ? stage : 2 * BENES_LOG - 2 - stage;
      for (int k = 0; k < BENES_N / 2; k++) begin
        low = ((k >> distance) << (distance + 1)) | (k & ((1 << distance) - 1));
        high = low + (1 << distance);
        if (setting[stage*(BENES_N/2)+k]) begin
          swap = lanes[low];
          lanes[low] = lanes[high];
          lanes[high] = swap;
        end
      end
    end
    return lanes[Z_MAX-1:0];
  endfunction

  function automatic logic perm_position(bank_cfg_t cfg, int row, int slot);
    logic enabled;
    enabled = 1'b0;
    for (int k = 0; k < PERM_SLOTS; k++) begin
      if ((slot == PERM_FIRST_SLOT + k) && cfg.dem.perm_enable[row][k]) begin
        enabled = 1'b1;
      end
    end
    return enabled;
  endfunction

  // DEM test code of the reduced build, NX 3, routed by the model's router.
  // Edges (check lane, DEM column) by Z:
  //   Z 2: row 0 (0,2) (1,0) and (0,0), row 1 (0,1) (1,2)
  //   Z 3: row 0 (0,2) (2,0) and (1,0) (2,1), row 1 (0,1) (1,2)
  //   Z 4: row 0 (0,2) (1,0) (3,1) and (2,0), row 1 (0,1) (2,2)
  // Row 2 is outside the code and keeps a stale enabled slot.
  function automatic bank_perm_t test_perm();
    bank_perm_t perm;
    perm = '0;
    perm[2][0] = '{mask: Z_MAX'('b0001), setting: '0};
    case (TEST_Z)
      2: begin
        perm[0][0] = '{mask: Z_MAX'('b0011), setting: PERM_SETTING_W'(5)};
        perm[0][1] = '{mask: Z_MAX'('b0001), setting: PERM_SETTING_W'(0)};
        perm[1][0] = '{mask: Z_MAX'('b0011), setting: PERM_SETTING_W'(43)};
      end
      3: begin
        perm[0][0] = '{mask: Z_MAX'('b0101), setting: PERM_SETTING_W'(4)};
        perm[0][1] = '{mask: Z_MAX'('b0110), setting: PERM_SETTING_W'(5)};
        perm[1][0] = '{mask: Z_MAX'('b0011), setting: PERM_SETTING_W'(43)};
      end
      default: begin
        perm[0][0] = '{mask: Z_MAX'('b1011), setting: PERM_SETTING_W'(37)};
        perm[0][1] = '{mask: Z_MAX'('b0100), setting: PERM_SETTING_W'(43)};
        perm[1][0] = '{mask: Z_MAX'('b0101), setting: PERM_SETTING_W'(1)};
      end
    endcase
    return perm;
  endfunction

  localparam bank_perm_t TEST_PERM = DEM ? test_perm() : '0;

  function automatic bank_cfg_t test_code(logic sliding);
    bank_cfg_t cfg;
    cfg = '0;
    cfg.geometry.mb = MB_W'(TEST_MB);
    cfg.geometry.nb = NB_W'(TEST_NB);
    cfg.geometry.z = Z_W'(TEST_Z);
    cfg.geometry.rounds = MB_W'(1);
    cfg.geometry.beats_per_round = MB_W'(2);
    if (!DEM) begin
      // shift (row + column) mod Z, all columns but the last in row 0
      for (int row = 0; row < TEST_MB; row++) begin
        for (int col = 0; col < TEST_NB - 1 + row; col++) begin
          cfg.rows[row][col] = '{
              valid: 1'b1,
              col: COL_W'(col),
              shift: SHIFT_W'((row + col) % TEST_Z)
          };
        end
      end
    end else begin
      // Row 0 has columns 0 and 1 and both permutation slots, over a stale
      // circulant in slot 2 that the enable hides. Row 1 has columns 1 and 2,
      // permutation slot 0 and column 0 in slot 3, whose enable is clear.
      cfg.rows[0][0] = '{valid: 1'b1, col: COL_W'(0), shift: SHIFT_W'(0)};
      cfg.rows[0][1] = '{valid: 1'b1, col: COL_W'(1), shift: SHIFT_W'(1 % TEST_Z)};
      cfg.rows[0][2] = '{valid: 1'b1, col: COL_W'(2), shift: SHIFT_W'(2 % TEST_Z)};
      cfg.rows[1][0] = '{valid: 1'b1, col: COL_W'(1), shift: SHIFT_W'(2 % TEST_Z)};
      cfg.rows[1][1] = '{valid: 1'b1, col: COL_W'(2), shift: SHIFT_W'(3 % TEST_Z)};
      cfg.rows[1][3] = '{valid: 1'b1, col: COL_W'(0), shift: SHIFT_W'(1 % TEST_Z)};
      cfg.dem.nx = NX_W'(TEST_NX);
      cfg.dem.perm_enable[0] = 2'b11;
      cfg.dem.perm_enable[1] = 2'b01;
      cfg.dem.perm_enable[2] = 2'b01;
    end
    cfg.norm = NORM_RESET;
    cfg.iter_cap = ITER_W'(CAP_LIMIT);
    cfg.logicals = LOGICAL_CNT_W'(2);
    cfg.deadline = DEADLINE_RESET;
    if (OSD) begin
      cfg.osd.enable = 1'b1;
      cfg.osd.k = OSD_K_W'(TEST_K);
      cfg.osd.order = OSD_ORDER_W'(2);
    end
    // sliding bank: windows of two rounds of one beat, committing one round
    if (sliding) begin
      cfg.geometry.rounds = MB_W'(2);
      cfg.geometry.beats_per_round = MB_W'(1);
      cfg.sliding.enable = 1'b1;
      cfg.sliding.commit_rounds = MB_W'(1);
      cfg.sliding.commit_mask = TEST_COMMIT_MASK;
      if (DEM) begin
        cfg.dem.commit_mask = TEST_DEM_COMMIT_MASK;
      end
    end
    return cfg;
  endfunction

  localparam bank_cfg_t TEST_CODE = test_code(1'b0);
  localparam bank_cfg_t TEST_CODE_SLIDING = test_code(SLIDING);

  // commit rule 10
  function automatic logic erasure_valid(bank_cfg_t cfg);
    logic ok;
    int unsigned words;
    words = int'(cfg.geometry.rounds) * int'(cfg.erasure.flag_beats);
    ok = (cfg.erasure.flag_beats == '0) || (words <= FW_MAX);
    for (int col = 0; col < NB_MAX; col++) begin
      if ((cfg.erasure.flag_beats != '0) && (col < int'(cfg.geometry.nb))
          && cfg.erasure.source[col].enable) begin
        ok = ok && (int'(cfg.erasure.source[col].word) < words);
      end
    end
    if ((cfg.erasure.flag_beats != '0) && (cfg.dem.nx != '0) && cfg.dem.source.enable) begin
      ok = ok && (int'(cfg.dem.source.word) < words);
    end
    return ok;
  endfunction

  // commit rules 11 to 13
  function automatic logic dem_valid(bank_cfg_t cfg, bank_perm_t perm);
    logic ok;
    perm_source_t [PERM_SLOTS-1:0] source;
    logic [Z_MAX-1:0][MB_W+1:0] weight;
    int unsigned column;
    ok = (int'(cfg.dem.nx) <= Z_MAX);
    weight = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int k = 0; k < PERM_SLOTS; k++) begin
        source[k] = perm_source(perm[row][k].setting);
      end
      for (int k = 0; k < PERM_SLOTS; k++) begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if ((row < int'(cfg.geometry.mb)) && cfg.dem.perm_enable[row][k]
              && perm[row][k].mask[lane]) begin
            column = int'(source[k][lane]);
            ok = ok && (lane < int'(cfg.geometry.z)) && (column < int'(cfg.dem.nx));
            weight[column] += 1'b1;
            if (cfg.sliding.enable
                && (row < int'(cfg.sliding.commit_rounds) * int'(cfg.geometry.beats_per_round))
                && (column < int'(cfg.dem.nx))) begin
              ok = ok && cfg.dem.commit_mask[column];
            end
          end
        end
      end
      // no check reaches one DEM column through both slots
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if ((row < int'(cfg.geometry.mb)) && (cfg.dem.perm_enable[row] == '1)
            && perm[row][0].mask[lane] && perm[row][1].mask[lane]
            && (source[0][lane] == source[1][lane])) begin
          ok = 1'b0;
        end
      end
    end
    for (int lane = 0; lane < Z_MAX; lane++) begin
      ok = ok && (weight[lane] <= (MB_W + 2)'(COL_WEIGHT_MAX));
    end
    return ok || (cfg.dem.nx == '0);
  endfunction

  // commit rules of the interface specification, cap limited for the proof
  function automatic logic bank_valid(bank_cfg_t cfg, bank_perm_t perm);
    logic ok;
    logic [NB_MAX-1:0][MB_W:0] weight;
    ok = (cfg.geometry.mb >= MB_W'(1)) && (cfg.geometry.mb <= MB_W'(MB_MAX))
         && (cfg.geometry.nb >= NB_W'(1)) && (cfg.geometry.nb <= NB_W'(NB_MAX))
         && (cfg.geometry.z >= Z_W'(2)) && (cfg.geometry.z <= Z_W'(Z_MAX))
         && (cfg.geometry.rounds >= MB_W'(1)) && (cfg.geometry.beats_per_round >= MB_W'(1))
         && ((int'(cfg.geometry.rounds) * int'(cfg.geometry.beats_per_round))
             == int'(cfg.geometry.mb))
         && (cfg.iter_cap >= ITER_W'(1)) && (cfg.iter_cap <= ITER_W'(CAP_LIMIT))
         && (cfg.norm >= NORM_W'(1)) && (cfg.norm <= NORM_W'(16))
         && (cfg.logicals <= LOGICAL_CNT_W'(LOGICALS));
    if (cfg.osd.enable) begin
      ok = ok && OSD && (cfg.osd.k >= OSD_K_W'(1)) && (cfg.osd.k <= OSD_K_W'(K_MAX))
           && (cfg.osd.order <= OSD_ORDER_W'(OSD_ORDER_MAX));
    end
    if (cfg.sliding.enable) begin
      ok = ok && (cfg.geometry.rounds >= MB_W'(2)) && (cfg.sliding.commit_rounds >= MB_W'(1))
           && (cfg.sliding.commit_rounds < cfg.geometry.rounds);
    end
    weight = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((row < int'(cfg.geometry.mb)) && cfg.rows[row][slot].valid
            && !perm_position(cfg, row, slot)) begin
          ok = ok && (cfg.rows[row][slot].col < COL_W'(cfg.geometry.nb))
               && (int'(cfg.rows[row][slot].shift) < int'(cfg.geometry.z));
          for (int other = 0; other < slot; other++) begin
            ok = ok && !(cfg.rows[row][other].valid
                         && (cfg.rows[row][other].col == cfg.rows[row][slot].col));
          end
          weight[cfg.rows[row][slot].col] += 1'b1;
          if (cfg.sliding.enable
              && (row < int'(cfg.sliding.commit_rounds) * int'(cfg.geometry.beats_per_round))) begin
            ok = ok && cfg.sliding.commit_mask[cfg.rows[row][slot].col];
          end
        end
      end
    end
    for (int col = 0; col < NB_MAX; col++) begin
      ok = ok && (weight[col] <= (MB_W + 1)'(COL_WEIGHT_MAX));
    end
    return ok && erasure_valid(cfg) && dem_valid(cfg, perm);
  endfunction

  if (FIXED_CODE && !(bank_valid(TEST_CODE, TEST_PERM) && bank_valid(TEST_CODE_SLIDING, TEST_PERM)))
  begin : g_test_code_check
    $error("test code fails the commit rules");
  end

  // O(b), from the start of the pass to its result
  function automatic logic [OSD_AGE_W-1:0] osd_bound(logic [NB_W-1:0] nb, logic [OSD_K_W-1:0] k);
    return OSD_AGE_W'(OSD_FIXED_CYCLES + int'(nb) + int'(k)
                      + 2 * ((int'(k) + OSD_GROUP - 1) / OSD_GROUP));
  endfunction

  // block-columns of a walk, NB + 1 with DEM columns
  function automatic logic [NB_W-1:0] walk_columns(bank_cfg_t cfg);
    return cfg.geometry.nb + NB_W'(cfg.dem.nx != '0);
  endfunction

  // J(b), and J(b) + O(b) with OSD enabled
  function automatic logic [CYCLES_W-1:0] job_bound(bank_cfg_t cfg);
    int unsigned issue;
    int unsigned cycles;
    issue = (int'(cfg.geometry.mb) > int'(PIPE_DEPTH)) ? int'(cfg.geometry.mb) : PIPE_DEPTH;
    cycles = JOB_FIXED_CYCLES + 2 * int'(walk_columns(cfg)) + (int'(cfg.iter_cap) + 1) * issue
             + 3 * PIPE_DEPTH;
    if (cfg.osd.enable) begin
      cycles += int'(osd_bound(walk_columns(cfg), cfg.osd.k));
    end
    return CYCLES_W'(cycles);
  endfunction

  function automatic logic [CYCLES_W-1:0] window_bound(bank_cfg_t cfg);
    return job_bound(cfg) + CYCLES_W'(cfg.geometry.mb) + CYCLES_W'(PIPE_DEPTH - HANDOFF_CYCLES);
  endfunction

  function automatic logic [CARRY_COUNT_W-1:0] carry_rows(bank_cfg_t cfg);
    return CARRY_COUNT_W'(int'(cfg.geometry.mb)
                          - int'(cfg.sliding.commit_rounds) * int'(cfg.geometry.beats_per_round));
  endfunction

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset is driven rather than assumed, so that every flop with a reset
  // starts from its reset value and the sweep before a proof can fold it.
  logic rst_ni;

  assign rst_ni = started_q;

  // configuration, constant over the whole trace
  bank_cfg_array_t                           store_cfg;
  bank_cfg_array_t                           cfg_last_q;
  bank_cfg_array_t                           cfg_first;
  bank_perm_array_t                          store_perm;
  bank_perm_array_t                          perm_last_q;
  logic            [BANKS-1:0][CYCLES_W-1:0] store_job_cycles;
  logic            [BANKS-1:0][CYCLES_W-1:0] window_cycles;

  // The configuration is taken in the reset cycle and held, which the
  // search handles far better than a free input assumed equal to its last value.
  always_ff @(posedge clk_i) begin
    cfg_last_q  <= store_cfg;
    perm_last_q <= store_perm;
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (FIXED_CODE) begin
        store_cfg[bank] = (bank == 1) ? TEST_CODE_SLIDING : TEST_CODE;
        store_cfg[bank].erasure = started_q ? cfg_last_q[bank].erasure : free_cfg_i[bank].erasure;
        cfg_first[bank] = (bank == 1) ? TEST_CODE_SLIDING : TEST_CODE;
        cfg_first[bank].erasure = free_cfg_i[bank].erasure;
        if (DEM) begin
          store_cfg[bank].dem.source = started_q ? cfg_last_q[bank].dem.source
                                                 : free_cfg_i[bank].dem.source;
          cfg_first[bank].dem.source = free_cfg_i[bank].dem.source;
        end
        store_perm[bank] = TEST_PERM;
      end else begin
        cfg_first[bank] = free_cfg_i[bank];
        store_cfg[bank] = started_q ? cfg_last_q[bank] : free_cfg_i[bank];
        store_perm[bank] = started_q ? perm_last_q[bank] : free_perm_i[bank];
        if (!DEM) begin
          cfg_first[bank].dem = '0;
          store_cfg[bank].dem = '0;
          store_perm[bank] = '0;
        end
      end
      store_job_cycles[bank] = job_bound(store_cfg[bank]);
      window_cycles[bank] = window_bound(store_cfg[bank]);
    end
  end

  always_comb begin
    if (!FIXED_CODE) begin
      assume (bank_valid(store_cfg[0], store_perm[0]));
      assume (bank_valid(store_cfg[1], store_perm[1]));
      if (BANK_Z != 0) begin
        assume (store_cfg[0].geometry.z == Z_W'(BANK_Z));
        assume (store_cfg[1].geometry.z == Z_W'(BANK_Z));
      end
    end else if (!DATA_CUT) begin
      assume (erasure_valid(store_cfg[0]));
      assume (erasure_valid(store_cfg[1]));
    end else if (!started_q) begin
      // Assumed on the input the fields are taken from, so that the held
      // fields, which reach only the cut erased mask, leave the model.
      assume (erasure_valid(cfg_first[0]));
      assume (erasure_valid(cfg_first[1]));
    end
  end

  // unit under proof with the confidence unit as its partner, and OSD as a timed model
  logic                         core_ingest_desc_ready;
  flag_words_t   [ WINDOWS-1:0] flags_q;
  flag_words_t   [ WINDOWS-1:0] core_flags;
  window_event_t                core_ingest_release;
  carry_write_t                 core_ingest_carry;
  logic          [CYCLES_W-1:0] core_ingest_remaining;
  table_req_t                   core_store_llr_req;
  conf_start_t                  core_conf_start;
  conf_result_t                 conf_core_result;
  logic          [   COL_W-1:0] conf_core_post_col;
  post_word_t                   core_conf_post_word;
  core_token_t                  core_decision_token;
  logic                         core_decision_token_valid;
  logic                         core_regfile_busy;
  logic                         core_stats_window;
  table_req_t                   conf_store_support_req;
  osd_start_t                   core_osd_start;
  logic                         core_osd_abort;
  row_slots_t    [  MB_MAX-1:0] core_osd_rows;
  window_syndrome_t             core_osd_residual;
  lane_mask_t                   core_osd_lane_valid;
  lane_mask_t                   core_osd_dem_active;
  logic          [   COL_W-1:0] osd_core_post_col;
  osd_result_t                  osd_core_result;
  window_syndrome_t             osd_core_patch;
  osd_event_t                   osd_core_event;
  osd_event_t                   core_stats_osd;

  imb_core u_core (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .store_cfg_i                (store_cfg),
      .store_perm_i               (store_perm),
      .ingest_core_desc_i         (ingest_core_desc_i),
      .ingest_core_desc_valid_i   (ingest_core_desc_valid_i),
      .core_ingest_desc_ready_o   (core_ingest_desc_ready),
      .ingest_core_syndrome_i     (ingest_core_syndrome_i),
      .core_ingest_release_o      (core_ingest_release),
      .core_ingest_carry_o        (core_ingest_carry),
      .core_ingest_remaining_o    (core_ingest_remaining),
      .store_job_cycles_i         (store_job_cycles),
      .core_store_llr_req_o       (core_store_llr_req),
      .store_core_llr_rdata_i     (store_core_llr_rdata_i),
      .ingest_core_flags_i        (core_flags),
      .core_conf_start_o          (core_conf_start),
      .conf_core_result_i         (conf_core_result),
      .conf_core_post_col_i       (conf_core_post_col),
      .core_conf_post_word_o      (core_conf_post_word),
      .core_osd_start_o           (core_osd_start),
      .core_osd_abort_o           (core_osd_abort),
      .core_osd_rows_o            (core_osd_rows),
      .core_osd_residual_o        (core_osd_residual),
      .core_osd_lane_valid_o      (core_osd_lane_valid),
      .core_osd_dem_active_o      (core_osd_dem_active),
      .osd_core_post_col_i        (osd_core_post_col),
      .osd_core_result_i          (osd_core_result),
      .osd_core_patch_i           (osd_core_patch),
      .osd_core_event_i           (osd_core_event),
      .decision_core_expired_i    (decision_core_expired_i),
      .core_decision_token_o      (core_decision_token),
      .core_decision_token_valid_o(core_decision_token_valid),
      .decision_core_token_ready_i(decision_core_token_ready_i),
      .core_regfile_busy_o        (core_regfile_busy),
      .core_stats_window_o        (core_stats_window),
      .core_stats_osd_o           (core_stats_osd)
  );

  imb_confidence u_confidence (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_conf_start_i         (core_conf_start),
      .conf_core_result_o        (conf_core_result),
      .conf_core_post_col_o      (conf_core_post_col),
      .core_conf_post_word_i     (core_conf_post_word),
      .conf_store_support_req_o  (conf_store_support_req),
      .store_conf_support_rdata_i(store_conf_support_rdata_i)
  );

  // OSD model: a result exactly O(b) cycles after a start that is not aborted, free data
  logic                 osd_pending_q;
  logic [OSD_AGE_W-1:0] osd_left_q;
  logic                 osd_result_valid;

  assign osd_result_valid = OSD && osd_pending_q && (osd_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      osd_pending_q <= 1'b0;
      osd_left_q <= '0;
    end else if (core_osd_start.valid) begin
      osd_pending_q <= 1'b1;
      osd_left_q <= osd_bound(core_osd_start.nb + NB_W'(core_osd_start.dem), core_osd_start.k) - 1'b1;
    end else if (core_osd_abort || osd_result_valid) begin
      osd_pending_q <= 1'b0;
    end else if (osd_pending_q) begin
      osd_left_q <= osd_left_q - 1'b1;
    end
  end

  always_comb begin
    osd_core_result = '0;
    osd_core_patch = '0;
    osd_core_event = '0;
    osd_core_post_col = '0;
    if (OSD) begin
      osd_core_result = free_osd_result_i;
      osd_core_result.valid = osd_result_valid;
      osd_core_patch = free_osd_patch_i;
      osd_core_event = free_osd_event_i;
      osd_core_post_col = free_osd_post_col_i;
    end
  end

  // handshakes
  logic desc_take;
  logic token_take;
  logic window_release;

  assign desc_take = ingest_core_desc_valid_i && core_ingest_desc_ready;
  assign token_take = core_decision_token_valid && decision_core_token_ready_i;
  assign window_release = core_ingest_release.valid;

  // flag words, free at the take of a window and held while it is in the core
  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      core_flags[window] = (desc_take && (ingest_core_desc_i.window == WIN_W'(window)))
                         ? free_flags_i : flags_q[window];
    end
  end

  always_ff @(posedge clk_i) begin
    flags_q <= core_flags;
  end

  always_comb begin
    if (READY_ALWAYS) begin
      assume (decision_core_token_ready_i);
    end
  end

  // descriptor held until taken
  logic      desc_wait_q;
  job_desc_t desc_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wait_q <= 1'b0;
      desc_last_q <= '0;
    end else begin
      desc_wait_q <= ingest_core_desc_valid_i && !core_ingest_desc_ready;
      desc_last_q <= ingest_core_desc_i;
    end
  end

  function automatic job_desc_t desc_held(job_desc_t desc);
    job_desc_t held;
    held = desc;
    if (DATA_CUT) begin
      held.tag = '0;
      held.outcome = '0;
    end
    return held;
  endfunction

  always_comb begin
    if (desc_wait_q) begin
      assume (ingest_core_desc_valid_i);
      assume (desc_held(ingest_core_desc_i) == desc_held(desc_last_q));
    end
  end

  // windows filled alternately, at most two held
  // A window is held from the take of its descriptor to its release, which is
  // the token handshake of a job or final window and the finish of a middle one.
  logic [       HELD_W-1:0] held_q;
  logic                     next_window_q;
  logic [      WINDOWS-1:0] window_used_q;
  logic [      WINDOWS-1:0] window_middle_q;
  logic                     attempt_open_q;
  logic                     decode_window_q;
  logic                     decode_middle_q;
  logic                     decode_bank_q;
  logic [CARRY_COUNT_W-1:0] carry_count_q;
  logic                     conf_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      next_window_q <= 1'b0;
      window_used_q <= '0;
      window_middle_q <= '0;
      attempt_open_q <= 1'b0;
    end else begin
      held_q <= held_q + HELD_W'(desc_take) - HELD_W'(window_release);
      if (desc_take) begin
        next_window_q <= !next_window_q;
        attempt_open_q <= ingest_core_desc_i.middle;
      end
      for (int window = 0; window < WINDOWS; window++) begin
        if (desc_take && (ingest_core_desc_i.window == WIN_W'(window))) begin
          window_used_q[window] <= 1'b1;
          window_middle_q[window] <= ingest_core_desc_i.middle;
        end else if (window_release && (core_ingest_release.window == WIN_W'(window))) begin
          window_used_q[window] <= 1'b0;
          window_middle_q[window] <= 1'b0;
        end
      end
    end
  end

  // descriptor in the decoder and its carry rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_window_q <= 1'b0;
      decode_middle_q <= 1'b0;
      decode_bank_q <= 1'b0;
      carry_count_q <= '0;
    end else if (desc_take) begin
      decode_window_q <= ingest_core_desc_i.window;
      decode_middle_q <= ingest_core_desc_i.middle;
      decode_bank_q <= ingest_core_desc_i.bank;
      carry_count_q <= '0;
    end else if (core_ingest_carry.valid) begin
      carry_count_q <= carry_count_q + 1'b1;
    end
  end

  // confidence pass of the window in the decoder, started and not yet returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_open_q <= 1'b0;
    end else if (desc_take) begin
      conf_open_q <= 1'b0;
    end else if (core_conf_start.valid) begin
      conf_open_q <= 1'b1;
    end else if (conf_core_result.valid) begin
      conf_open_q <= 1'b0;
    end
  end

  // A bounded proof starts the alternation at either window, so that its
  // first job also reads and releases window 1.
  logic window_first;
  logic window_first_q;

  always_ff @(posedge clk_i) begin
    window_first_q <= window_first_i;
  end

  always_comb begin
    if (started_q) begin
      assume (window_first_i == window_first_q);
    end
  end

  assign window_first = WINDOW_FIRST_FREE && window_first_i;

  always_comb begin
    if (ingest_core_desc_valid_i) begin
      assume (held_q < HELD_W'(WINDOWS));
      assume (ingest_core_desc_i.window == (next_window_q ^ window_first));
    end
  end

  // A middle window, and the final window of an attempt of more than one,
  // is handed over only once the other buffer is free.
  always_comb begin
    if (ingest_core_desc_valid_i) begin
      if (!SLIDING) begin
        assume (!ingest_core_desc_i.middle);
      end
      if (ingest_core_desc_i.middle) begin
        assume (store_cfg[ingest_core_desc_i.bank].sliding.enable);
        assume (!ingest_core_desc_i.frame_error);
        assume (ingest_core_desc_i.outcome == '0);
      end
      if (ingest_core_desc_i.middle || (attempt_open_q && !ingest_core_desc_i.frame_error)) begin
        assume (held_q == '0);
      end
    end
  end

  // window contents and deadline levels
  window_syndrome_t [WINDOWS-1:0] syndrome_last_q;
  logic             [WINDOWS-1:0] expired_last_q;
  logic             [WINDOWS-1:0] window_busy;
  logic                           syndrome_zero;

  always_ff @(posedge clk_i) begin
    syndrome_last_q <= ingest_core_syndrome_i;
    expired_last_q  <= decision_core_expired_i;
  end

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      window_busy[window] = window_used_q[window]
                            || (ingest_core_desc_valid_i
                                && (ingest_core_desc_i.window == WIN_W'(window)));
    end
  end

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      if (window_used_q[window] && started_q && !DATA_CUT) begin
        assume (ingest_core_syndrome_i[window] == syndrome_last_q[window]);
      end
      if (decision_core_expired_i[window]) begin
        assume (window_busy[window]);
      end
      if (expired_last_q[window] && window_used_q[window] && started_q) begin
        assume (decision_core_expired_i[window]);
      end
    end
  end

  // lanes at and above Z are zero, and the zero flag matches the window
  always_comb begin
    syndrome_zero = 1'b1;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if ((row < int'(store_cfg[ingest_core_desc_i.bank].geometry.mb))
            && (lane < int'(store_cfg[ingest_core_desc_i.bank].geometry.z))
            && ingest_core_syndrome_i[ingest_core_desc_i.window][row][lane]) begin
          syndrome_zero = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (ingest_core_desc_valid_i) begin
      for (int row = 0; row < MB_MAX; row++) begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if (lane >= int'(store_cfg[ingest_core_desc_i.bank].geometry.z)) begin
            assume (!ingest_core_syndrome_i[ingest_core_desc_i.window][row][lane]);
          end
        end
      end
      if (!ingest_core_desc_i.frame_error) begin
        assume (ingest_core_desc_i.zero_syndrome == syndrome_zero);
      end
    end
  end

  // token held until taken
  logic        token_wait_q;
  logic        token_shown_q;
  core_token_t token_last_q;
  logic        token_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_wait_q  <= 1'b0;
      token_shown_q <= 1'b0;
      token_last_q  <= '0;
    end else begin
      token_wait_q  <= core_decision_token_valid && !decision_core_token_ready_i;
      token_shown_q <= core_decision_token_valid && !decision_core_token_ready_i;
      token_last_q  <= core_decision_token;
    end
  end

  assign token_first = core_decision_token_valid && !token_shown_q;

  // one watched job, chosen freely when it is handed over
  logic                   watch_armed_q;
  logic                   watch_done_q;
  logic      [HELD_W-1:0] watch_ahead_q;
  job_desc_t              watch_desc_q;
  logic      [ AGE_W-1:0] watch_age_q;
  logic                   watch_after_middle_q;
  logic                   watch_start;
  logic                   watch_live;
  logic      [HELD_W-1:0] watch_ahead;
  job_desc_t              watch_desc;
  logic                   watch_hit;
  logic      [ AGE_W-1:0] watch_age;

  assign watch_start = ingest_core_desc_valid_i && !desc_wait_q && watch_choose_i
                       && !watch_armed_q && !watch_done_q;
  assign watch_live = watch_armed_q || watch_start;
  assign watch_ahead = watch_armed_q ? watch_ahead_q : held_q;
  assign watch_desc = watch_armed_q ? watch_desc_q : ingest_core_desc_i;
  assign watch_hit = watch_live && window_release && (watch_ahead == '0);
  assign watch_age = watch_armed_q ? watch_age_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_ahead_q <= '0;
      watch_desc_q  <= '0;
      watch_age_q   <= '0;
      watch_after_middle_q <= 1'b0;
    end else begin
      if (watch_hit) begin
        watch_armed_q <= 1'b0;
        watch_done_q  <= 1'b1;
      end else if (watch_start) begin
        watch_armed_q <= 1'b1;
      end
      if (watch_live) begin
        watch_ahead_q <= watch_ahead - HELD_W'(window_release);
        // time waiting behind an earlier window does not count
        if (window_release) begin
          watch_age_q <= '0;
        end else if (watch_age != '1) begin
          watch_age_q <= watch_age + 1'b1;
        end
      end
      if (watch_start) begin
        watch_desc_q <= ingest_core_desc_i;
        watch_after_middle_q <= attempt_open_q;
      end
    end
  end

  // properties
  if (PROPERTY == PROPERTY_ORDER) begin : g_order
    logic             [       AGE_W-1:0] stall_q;
    logic             [    CYCLES_W-1:0] progress_bound;
    logic             [BANKS-1:0][CYCLES_W-1:0] bank_bound;
    bank_cfg_t                           decode_cfg;
    logic             [      NB_MAX-1:0] decode_columns;
    lane_mask_t                          decode_lanes;
    logic             [      NB_MAX-1:0] col_mask_expected;
    logic                                release_middle;

    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_bound[bank] = (window_cycles[bank] > store_job_cycles[bank])
                         ? window_cycles[bank] : store_job_cycles[bank];
      end
    end

    assign progress_bound = (bank_bound[0] > bank_bound[1]) ? bank_bound[0] : bank_bound[1];
    assign decode_cfg = store_cfg[decode_bank_q];
    assign col_mask_expected = decode_middle_q ? decode_cfg.sliding.commit_mask : '1;
    assign release_middle = window_release && window_middle_q[core_ingest_release.window];

    always_comb begin
      for (int col = 0; col < NB_MAX; col++) begin
        decode_columns[col] = (NB_W'(col) < decode_cfg.geometry.nb);
      end
      for (int lane = 0; lane < Z_MAX; lane++) begin
        decode_lanes[lane] = (Z_W'(lane) < decode_cfg.geometry.z);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_q <= '0;
      end else if (((held_q != '0) || ingest_core_desc_valid_i) && !core_decision_token_valid
                   && !window_release) begin
        stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
      end else begin
        stall_q <= '0;
      end
    end

    // releases and tokens in descriptor order, a token for every window but a middle one
    always_comb begin
      if (rst_ni) begin
        assert (!window_release || (held_q != '0));
        assert (!token_take || (window_release
                                && (core_ingest_release.window == core_decision_token.window)));
        assert (!window_release || (token_take == !window_middle_q[core_ingest_release.window]));
        assert (!watch_hit || (core_ingest_release.window == watch_desc.window));
        assert (!watch_hit || (token_take == !watch_desc.middle));
        assert (!(watch_hit && token_take) || (core_decision_token.tag == watch_desc.tag));
        assert (!(watch_hit && token_take) || (core_decision_token.outcome == watch_desc.outcome));
        assert (!(watch_hit && token_take) || (core_decision_token.bank == watch_desc.bank));
        assert (!(watch_hit && token_take) || (core_decision_token.window == watch_desc.window));
        assert (!(watch_hit && token_take) || ((core_decision_token.status == STATUS_FRAME_ERROR)
                                               == watch_desc.frame_error));
        assert (!token_wait_q || (core_decision_token_valid
                                  && (core_decision_token == token_last_q)));
        assert (!PROGRESS || (CYCLES_W'(stall_q) <= progress_bound));
      end
    end

    // a middle window is finished before the next descriptor is taken
    always_comb begin
      if (rst_ni) begin
        assert (!desc_take || (window_middle_q == '0));
      end
    end

    // carry rows of a middle window, in order, into the other buffer, before its release
    always_comb begin
      if (rst_ni) begin
        assert (!core_ingest_carry.valid || (window_middle_q[decode_window_q]
                                             && (core_ingest_carry.window != decode_window_q)));
        assert (!core_ingest_carry.valid
                || ((MB_W'(core_ingest_carry.row) == carry_count_q)
                    && (carry_count_q < carry_rows(decode_cfg))));
        assert (!core_ingest_carry.valid
                || ((core_ingest_carry.data & ~decode_lanes) == '0));
        assert (!release_middle
                || ((carry_count_q + CARRY_COUNT_W'(core_ingest_carry.valid))
                    == carry_rows(decode_cfg)));
        // the result of its confidence pass is in before the buffer goes
        assert (!release_middle || !conf_open_q);
      end
    end

    // confidence pass over the committed block-columns of a middle window
    always_comb begin
      if (rst_ni) begin
        assert (!core_conf_start.valid
                || (((core_conf_start.col_mask ^ col_mask_expected) & decode_columns) == '0));
      end
    end

    // and over the active DEM columns, committed ones only for a middle window
    if (DEM) begin : g_dem_conf
      lane_mask_t dem_lanes;
      lane_mask_t dem_mask_expected;

      always_comb begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          dem_lanes[lane] = (NX_W'(lane) < decode_cfg.dem.nx);
        end
      end

      assign dem_mask_expected = dem_lanes & (decode_middle_q ? decode_cfg.dem.commit_mask : '1);

      always_comb begin
        if (rst_ni) begin
          assert (!core_conf_start.valid || (core_conf_start.dem == (decode_cfg.dem.nx != '0)));
          assert (!(core_conf_start.valid && core_conf_start.dem)
                  || (core_conf_start.dem_mask == dem_mask_expected));
        end
      end

      always_comb begin
        if (rst_ni) begin
          cover (watch_hit && token_take && (core_decision_token.status == STATUS_DECODED)
                 && (store_cfg[watch_desc.bank].dem.nx != '0) && (core_decision_token.iterations != '0));
          cover (watch_hit && watch_desc.middle && (store_cfg[watch_desc.bank].dem.nx != '0));
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (watch_hit && (core_decision_token.status == STATUS_DECODED)
               && core_decision_token.converged && (core_decision_token.iterations != '0));
        cover (watch_hit && watch_desc.middle && (carry_rows(decode_cfg) == CARRY_COUNT_W'(2)));
        cover (watch_hit && token_take && watch_after_middle_q
               && (core_decision_token.status == STATUS_DECODED));
        cover (watch_hit && token_take && (core_decision_token.status == STATUS_DECODED)
               && (core_decision_token.erased != '0));
      end
    end

    if (OSD) begin : g_osd_cover
      always_comb begin
        if (rst_ni) begin
          cover (watch_hit && token_take && core_decision_token.osd);
          cover (watch_hit && watch_desc.middle && u_core.u_core_osd.solved_q);
        end
      end
    end
  end

  if (PROPERTY == PROPERTY_CONVERGED) begin : g_converged
    post_word_t       [NB_MAX-1:0] post;
    post_word_t                    dem_post;
    lane_mask_t       [MB_MAX-1:0] hard_syndrome;
    window_syndrome_t              token_syndrome;
    logic                          syndrome_match;

    assign post = u_core.u_posterior.post_q;
    assign token_syndrome = ingest_core_syndrome_i[core_decision_token.window];

    if (DEM) begin : g_dem_post
      assign dem_post = u_core.u_posterior.dem_q;
    end else begin : g_no_dem_post
      assign dem_post = '0;
    end

    // syndrome of the hard decision over the test code, DEM edges by the
    // network of the specification
    always_comb begin
      hard_syndrome = '0;
      for (int row = 0; row < TEST_MB; row++) begin
        for (int lane = 0; lane < TEST_Z; lane++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (TEST_CODE.rows[row][slot].valid && !perm_position(TEST_CODE, row, slot)) begin
              hard_syndrome[row][lane] ^= post[TEST_CODE.rows[row][slot].col]
                  [(lane + int'(TEST_CODE.rows[row][slot].shift)) % TEST_Z][POST_W-1];
            end
          end
          for (int k = 0; k < PERM_SLOTS; k++) begin
            if (TEST_CODE.dem.perm_enable[row][k] && TEST_PERM[row][k].mask[lane]) begin
              hard_syndrome[row][lane] ^=
                  dem_post[perm_source(TEST_PERM[row][k].setting)[lane]][POST_W-1];
            end
          end
        end
      end
    end

    always_comb begin
      syndrome_match = 1'b1;
      for (int row = 0; row < TEST_MB; row++) begin
        for (int lane = 0; lane < TEST_Z; lane++) begin
          if (hard_syndrome[row][lane] != token_syndrome[row][lane]) begin
            syndrome_match = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (!(token_first && (core_decision_token.status == STATUS_DECODED)
                  && core_decision_token.converged) || syndrome_match);
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (token_first && (core_decision_token.status == STATUS_DECODED)
               && core_decision_token.converged && (core_decision_token.iterations != '0)
               && (token_syndrome != '0));
      end
    end

    if (DEM) begin : g_dem_cover
      lane_mask_t dem_hard;

      always_comb begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          dem_hard[lane] = dem_post[lane][POST_W-1] && (lane < TEST_NX);
        end
      end

      always_comb begin
        if (rst_ni) begin
          cover (token_first && (core_decision_token.status == STATUS_DECODED)
                 && core_decision_token.converged && (core_decision_token.iterations != '0)
                 && (dem_hard != '0));
        end
      end
    end
  end

  if (PROPERTY == PROPERTY_LATENCY) begin : g_latency
    logic [CYCLES_W-1:0] watch_bound;

    assign watch_bound = watch_desc.middle ? window_cycles[watch_desc.bank]
                                           : store_job_cycles[watch_desc.bank];

    always_comb begin
      if (rst_ni) begin
        assert (!watch_live || (CYCLES_W'(watch_age) <= watch_bound));
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (watch_hit && (core_decision_token.status == STATUS_DECODED)
               && !core_decision_token.converged);
        cover (watch_hit && watch_desc.middle);
        cover (watch_hit && !watch_desc.middle && watch_after_middle_q
               && (core_decision_token.status == STATUS_DECODED));
        cover (watch_hit && token_take && (core_decision_token.status == STATUS_DECODED)
               && (core_decision_token.erased != '0));
      end
    end

    if (OSD) begin : g_osd_cover
      always_comb begin
        if (rst_ni) begin
          cover (watch_hit && token_take && core_decision_token.osd);
          cover (watch_hit && watch_desc.middle && u_core.u_core_osd.solved_q);
        end
      end
    end
  end

  if (PROPERTY == PROPERTY_PRIOR) begin : g_prior
    bank_cfg_t            decode_cfg;
    lane_mask_t           decode_lanes;
    erasure_source_t      source;
    logic                 prior_check_q;
    logic       [COL_W-1:0] prior_col_q;
    lane_mask_t           prior_erased_q;
    lane_mask_t           prior_lanes_q;
    post_t                prior_value_q;
    post_word_t           prior_word;

    assign decode_cfg = store_cfg[decode_bank_q];
    assign source = decode_cfg.erasure.source[core_store_llr_req.col];

    always_comb begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        decode_lanes[lane] = (Z_W'(lane) < decode_cfg.geometry.z);
      end
    end

    // The read data of the table comes one cycle after the request, with
    // the initialization write of that column.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prior_check_q <= 1'b0;
        prior_col_q <= '0;
        prior_erased_q <= '0;
        prior_lanes_q <= '0;
        prior_value_q <= '0;
      end else begin
        prior_check_q <= core_store_llr_req.valid;
        if (core_store_llr_req.valid) begin
          prior_col_q <= core_store_llr_req.col;
          prior_erased_q <= '0;
          if ((decode_cfg.erasure.flag_beats != '0) && source.enable
              && (int'(source.word) < FW_MAX)) begin
            prior_erased_q <= core_flags[decode_window_q][source.word] & decode_lanes;
          end
          prior_lanes_q <= decode_lanes;
          prior_value_q <= post_t'(decode_cfg.erasure.prior);
        end
      end
    end

    // erased lane the prior, active lane the table, inactive lane 0
    always_comb begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (prior_erased_q[lane]) begin
          prior_word[lane] = prior_value_q;
        end else if (prior_lanes_q[lane]) begin
          prior_word[lane] = post_t'(store_core_llr_rdata_i[lane*LLR_W+:LLR_W]);
        end else begin
          prior_word[lane] = '0;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (!prior_check_q || (u_core.init_post_write.valid
                                   && (u_core.init_post_write.col == prior_col_q)
                                   && (u_core.init_post_write.word == prior_word)));
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (prior_check_q && (prior_erased_q != '0) && (prior_erased_q != prior_lanes_q));
        cover (token_take && (core_decision_token.status == STATUS_DECODED)
               && (core_decision_token.erased != '0));
      end
    end
  end

  if ((PROPERTY == PROPERTY_IDLE) || IDLE_LEMMAS) begin : g_idle
    logic              core_idle;
    logic              core_hold;
    logic              pipe_empty;
    logic [NB_MAX-1:0] code_columns;

    // the scheduler's state type is local to it, and its idle state is the first
    assign core_idle = (u_core.u_control.state_q == CORE_IDLE);
    assign core_hold = (u_core.u_control.state_q == CORE_FINISH)
                       || ((u_core.u_control.state_q == CORE_TOKEN) && (u_core.u_control.token_q.status == STATUS_DECODED));
    assign pipe_empty = !u_core.sched_core_valid_s1 && !u_core.valid_s2_q && !u_core.valid_s3_q
                        && !u_core.valid_s4_q && !u_core.u_cn_array.cn_valid_s3_q
                        && !u_core.u_cn_array.cn_valid_s4_q
                        && !u_core.u_convergence.verdict_valid_q
                        && (u_core.u_scheduler.history_valid_q == '0)
                        && (u_core.u_scheduler.state_q == '0);

    always_comb begin
      for (int col = 0; col < NB_MAX; col++) begin
        code_columns[col] = (NB_W'(col) < u_core.u_control.job_cfg_q.geometry.nb);
      end
    end

    logic idle_empty;
    logic idle_no_carry;
    logic post_held;
    logic conf_apart;

    // an idle core holds nothing of its last job but data
    assign idle_empty = !core_idle || (pipe_empty && !u_core.u_init.init_wr_valid_q
                                       && !u_core.u_control.conf_start_q.valid && !core_decision_token_valid);
    // and no carry sweep or carry write of a middle window
    assign idle_no_carry = !core_idle || (!u_core.carry_s2_q && !u_core.u_carry.pending_q
                                          && !core_ingest_carry.valid);
    // posterior held from the verdict to the token
    assign post_held = !core_hold || ((u_core.u_posterior.post_we & code_columns) == '0);
    // a pass abandoned by a timeout never ends as the next pass starts
    assign conf_apart = !(core_conf_start.valid && conf_core_result.valid);

    if (PROPERTY == PROPERTY_IDLE) begin : g_prove
      always_comb begin
        if (rst_ni) begin
          assert (idle_empty);
          assert (idle_no_carry);
          assert (post_held);
          assert (conf_apart);
        end
      end

      always_comb begin
        if (rst_ni) begin
          cover (desc_take && !ingest_core_desc_i.frame_error && u_core.u_control.conf_busy_q);
        end
      end
    end else begin : g_assume
      always_comb begin
        if (rst_ni) begin
          assume (idle_empty);
          assume (idle_no_carry);
          assume (post_held);
          assume (conf_apart);
        end
      end
    end
  end

endmodule
