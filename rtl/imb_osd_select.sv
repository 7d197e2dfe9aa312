module imb_osd_select
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   core_osd_tap_clear_i,
    input logic                   core_osd_tap_valid_i,
    input logic       [COL_W-1:0] core_osd_tap_col_i,
    input post_word_t             core_osd_tap_word_i,
    input lane_mask_t             core_osd_lane_valid_i,
    input lane_mask_t             core_osd_dem_active_i,

    /* verilator lint_off UNUSEDSIGNAL */
    input osd_start_t osd_select_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       osd_select_abort_i,

    output logic       [        COL_W-1:0] select_post_col_o,
    input  post_word_t                     post_select_word_i,
    output table_req_t                     select_store_support_req_o,
    input  logic       [SUPPORT_ROW_W-1:0] store_select_support_rdata_i,

    output osd_group_t select_build_group_o
);

  localparam int unsigned THRESHOLD_W = OSD_KEY_W + 1;
  localparam int unsigned COMPACT = (Z_MAX < K_MAX) ? Z_MAX : K_MAX;
  localparam int unsigned ISSUE_W = OSD_K_W - 2;
  localparam int unsigned AGE_W = NB_W + 3;
  localparam int unsigned COLS = 1 << COL_W;
  // compaction steps before and after the s3 register
  localparam int unsigned EARLY_STEPS = LANE_W / 2;
  localparam int unsigned LATE_STEPS = LANE_W - EARLY_STEPS;
  // positions are ready after the last buffer write, groups follow one cycle later
  localparam int unsigned RANK_AGE = 4;
  localparam int unsigned ISSUE_AGE = 5;

  typedef logic [Z_W-1:0] lane_count_t;
  typedef lane_count_t [Z_MAX-1:0] lane_prefix_t;

  typedef struct packed {
    logic valid;
    logic [LANE_W-1:0] skip;
    logic [LANE_W-1:0] lane;
    osd_key_t key;
    logic [LOGICALS-1:0] logical;
  } moving_t;

  typedef struct packed {
    logic valid;
    logic [LATE_STEPS-1:0] skip;
    logic [LANE_W-1:0] lane;
    osd_key_t key;
    logic [LOGICALS-1:0] logical;
  } late_t;

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    osd_key_t key;
    logic [LOGICALS-1:0] logical;
  } packed_t;

  function automatic osd_key_t key_of(input post_t value);
    return value[POST_W-1] ? OSD_KEY_W'(-value) : OSD_KEY_W'(value);
  endfunction

  // balanced adder tree
  function automatic lane_count_t lane_total(input lane_mask_t bits);
    lane_count_t [Z_MAX-1:0] level;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      level[lane] = Z_W'(bits[lane]);
    end
    for (int width = Z_MAX; width > 1; width = (width + 1) / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
      if (width % 2 == 1) begin
        level[width/2] = level[width-1];
      end
    end
    return level[0];
  endfunction

  // inclusive prefix counts, Sklansky form
  function automatic lane_prefix_t lane_prefix(input lane_mask_t bits);
    lane_prefix_t counts;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      counts[lane] = Z_W'(bits[lane]);
    end
    for (int span = 1; span < Z_MAX; span = span * 2) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if ((lane / span) % 2 == 1) begin
          counts[lane] = counts[lane] + counts[(lane/span)*span-1];
        end
      end
    end
    return counts;
  endfunction

  // pass
  logic                                              pass_busy_q;
  logic              [      AGE_W-1:0]               pass_age_q;
  logic                                              pass_bank_q;
  logic              [       NB_W-1:0]               pass_cols_q;
  logic                                              pass_dem_q;
  logic              [    OSD_K_W-1:0]               pass_k_q;
  logic              [       COLS-1:0]               pass_col_mask_q;
  lane_mask_t                                        pass_lanes_q;
  lane_mask_t                                        pass_dem_lanes_q;
  lane_mask_t                                        pass_dem_mask_q;
  lane_mask_t                                        tap_lanes;
  logic              [THRESHOLD_W-1:0]               threshold_q;
  logic              [    OSD_K_W-1:0]               ties_left_q;
  osd_threshold_t                                    threshold;
  logic                                              walk_issue;
  logic              [      COL_W-1:0]               walk_col;

  // s1: keys and lane selection
  logic                                              walk_s1_valid_q;
  logic              [      COL_W-1:0]               walk_col_s1_q;
  osd_word_keys_t                                    key_s1_q;
  lane_mask_t                                        lanes_s1_q;
  lane_mask_t                                        below_s1;
  lane_mask_t                                        tie_s1;
  lane_mask_t                                        select_s1;
  lane_prefix_t                                      tie_prefix_s1;
  logic                                              tap_s1_valid;
  logic                                              tap_s2_valid;
  lane_mask_t                                        fresh_s1;
  logic              [OSD_COUNT_W-1:0]               kept_s2;
  logic              [    OSD_K_W-1:0]               ties_taken_s1;

  // s2: compaction, first steps
  logic                                              walk_s2_valid_q;
  logic              [      COL_W-1:0]               walk_col_s2_q;
  lane_mask_t                                        select_s2_q;
  osd_word_keys_t                                    key_s2_q;
  logic              [      Z_MAX-1:0][LOGICALS-1:0] logical_s2;
  lane_mask_t                                        commit_s2;
  lane_prefix_t                                      skip_prefix_s2;
  moving_t           [      Z_MAX-1:0]               moving_s2;
  // a word never adds more than K_MAX records, so the top bit goes unused at full size
  /* verilator lint_off UNUSEDSIGNAL */
  lane_count_t                                       taken_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // s3: last compaction steps, append to the buffer
  logic                                              walk_s3_valid_q;
  logic              [      COL_W-1:0]               walk_col_s3_q;
  late_t             [      Z_MAX-1:0]               late_s3_q;
  packed_t           [    COMPACT-1:0]               packed_s3;
  logic              [OSD_COUNT_W-1:0]               taken_s3_q;
  packed_t           [      K_MAX-1:0]               shifted_s3;
  logic              [OSD_COUNT_W-1:0]               base_s2;
  logic              [      K_MAX-1:0]               write_s2;
  logic              [OSD_COUNT_W-1:0]               base_s3_q;
  logic              [      K_MAX-1:0]               write_s3_q;
  logic              [      K_MAX-1:0]               write_s3;
  osd_store_update_t                                 update_s3;
  osd_key_store_t                                    store;

  // buffer, positions and groups
  osd_cand_t         [      K_MAX-1:0]               record_q;
  logic              [OSD_COUNT_W-1:0]               record_count_q;
  logic              [OSD_COUNT_W-1:0]               record_count_next;
  logic                                              record_count_load;
  logic                                              issue_phase;
  logic                                              rank_now;
  logic                                              issue_now;
  logic              [    ISSUE_W-1:0]               issue_q;
  logic              [    ISSUE_W-1:0]               issue_total;
  osd_group_t                                        group_q;

  // the DEM word of the tap counts the active DEM lanes
  assign tap_lanes = (core_osd_tap_col_i == COL_W'(DEM_COL)) ? core_osd_dem_active_i : core_osd_lane_valid_i;

  imb_osd_threshold u_threshold (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_osd_tap_clear_i        (core_osd_tap_clear_i),
      .core_osd_tap_valid_i        (core_osd_tap_valid_i),
      .core_osd_lane_valid_i       (tap_lanes),
      .select_threshold_key_s1_i   (key_s1_q),
      .threshold_select_tap_s1_o   (tap_s1_valid),
      .threshold_select_fresh_s1_o (fresh_s1),
      .threshold_select_tap_s2_o   (tap_s2_valid),
      .threshold_select_kept_s2_o  (kept_s2),
      .select_threshold_key_s2_i   (key_s2_q),
      .select_threshold_store_i    (store),
      .threshold_select_update_s3_o(update_s3),
      .select_threshold_start_i    (osd_select_start_i.valid),
      .select_threshold_k_i        (osd_select_start_i.k),
      .threshold_select_threshold_o(threshold)
  );

  // pass control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_busy_q <= 1'b0;
      pass_age_q <= '0;
      pass_bank_q <= 1'b0;
      pass_cols_q <= '0;
      pass_dem_q <= 1'b0;
      pass_k_q <= '0;
      pass_col_mask_q <= '0;
      pass_lanes_q <= '0;
      pass_dem_lanes_q <= '0;
      pass_dem_mask_q <= '0;
      threshold_q <= '0;
    end else if (osd_select_start_i.valid) begin
      pass_busy_q <= 1'b1;
      pass_age_q <= '0;
      pass_bank_q <= osd_select_start_i.bank;
      pass_cols_q <= osd_select_start_i.nb + NB_W'(osd_select_start_i.dem);
      pass_dem_q <= osd_select_start_i.dem;
      pass_k_q <= osd_select_start_i.k;
      pass_col_mask_q <= COLS'(osd_select_start_i.col_mask);
      for (int lane = 0; lane < Z_MAX; lane++) begin
        pass_lanes_q[lane] <= (Z_W'(lane) < osd_select_start_i.z);
      end
      pass_dem_lanes_q <= osd_select_start_i.dem ? core_osd_dem_active_i : '0;
      pass_dem_mask_q  <= osd_select_start_i.dem_mask;
    end else if (osd_select_abort_i) begin
      pass_busy_q <= 1'b0;
    end else if (pass_busy_q) begin
      if (pass_age_q == AGE_W'(1)) begin
        threshold_q <= threshold.key;
      end
      pass_busy_q <= !(issue_phase && (issue_q + 1'b1 >= issue_total));
      pass_age_q  <= pass_age_q + 1'b1;
    end
  end

  // Age 0 is the second cycle of the pass, in which the threshold search counts its bin. The key
  // and ties follow at age 1, and the walk reads block-columns at ages 1 to nb and the DEM word
  // at age nb + 1.
  assign walk_issue = pass_busy_q && (pass_age_q != '0) && (pass_age_q <= AGE_W'(pass_cols_q));
  assign walk_col = (pass_dem_q && (pass_age_q == AGE_W'(pass_cols_q))) ? COL_W'(DEM_COL)
                                                                       : COL_W'(pass_age_q - 1'b1);
  assign select_post_col_o = walk_col;

  always_comb begin
    select_store_support_req_o = '0;
    select_store_support_req_o.valid = walk_s1_valid_q;
    select_store_support_req_o.bank = pass_bank_q;
    select_store_support_req_o.col = walk_col_s1_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_s1_valid_q <= 1'b0;
      walk_s2_valid_q <= 1'b0;
      walk_s3_valid_q <= 1'b0;
    end else if (osd_select_start_i.valid || osd_select_abort_i) begin
      walk_s1_valid_q <= 1'b0;
      walk_s2_valid_q <= 1'b0;
      walk_s3_valid_q <= 1'b0;
    end else begin
      walk_s1_valid_q <= walk_issue;
      walk_s2_valid_q <= walk_s1_valid_q;
      walk_s3_valid_q <= walk_s2_valid_q;
    end
  end

  // pipeline data, loaded by the words of the two walks only
  always_ff @(posedge clk_i) begin
    if (walk_issue || core_osd_tap_valid_i) begin
      walk_col_s1_q <= walk_col;
      lanes_s1_q <= (walk_col == COL_W'(DEM_COL)) ? pass_dem_lanes_q : pass_lanes_q;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        key_s1_q.lane[lane] <=
            key_of(core_osd_tap_valid_i ? core_osd_tap_word_i[lane] : post_select_word_i[lane]);
      end
    end
  end

  // Lanes below the threshold key, and ties in column order up to the admitted count. The lane
  // mask of the word is registered with its keys to keep it off the path into ties_left_q.
  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      below_s1[lane] = lanes_s1_q[lane] && ({1'b0, key_s1_q.lane[lane]} < threshold_q);
      tie_s1[lane]   = lanes_s1_q[lane] && ({1'b0, key_s1_q.lane[lane]} == threshold_q);
    end
    tie_prefix_s1 = lane_prefix(tie_s1);
    for (int lane = 0; lane < Z_MAX; lane++) begin
      select_s1[lane] = below_s1[lane]
                        || (tie_s1[lane] && (tie_prefix_s1[lane] <= Z_W'(ties_left_q)));
    end
    if (tie_prefix_s1[Z_MAX-1] < Z_W'(ties_left_q)) begin
      ties_taken_s1 = OSD_K_W'(tie_prefix_s1[Z_MAX-1]);
    end else begin
      ties_taken_s1 = ties_left_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ties_left_q <= '0;
    end else if (pass_busy_q && (pass_age_q == AGE_W'(1))) begin
      ties_left_q <= threshold.ties;
    end else if (walk_s1_valid_q) begin
      ties_left_q <= ties_left_q - ties_taken_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_s1_valid_q || tap_s1_valid) begin
      walk_col_s2_q <= walk_col_s1_q;
      select_s2_q <= tap_s1_valid ? fresh_s1 : select_s1;
      key_s2_q <= key_s1_q;
    end
  end

  // The support row is requested one cycle after the posterior word, so it arrives with
  // the selected lanes and needs no pipeline register.
  assign commit_s2 = (walk_col_s2_q == COL_W'(DEM_COL)) ? pass_dem_mask_q : {Z_MAX{pass_col_mask_q[walk_col_s2_q]}};

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      for (int logical = 0; logical < LOGICALS; logical++) begin
        logical_s2[lane][logical] = store_select_support_rdata_i[logical*Z_MAX+lane] && commit_s2[lane];
      end
    end
  end

  // Compact the selected lanes, each moving down by the unselected lanes below it. A lane
  // that moves on leaves its data behind with the valid bit clear, so every step is a plain mux.
  // The steps of the upper skip bits run after the s3 register, where the tapped words of the
  // first walk still reach the key store in the same cycle.
  always_comb begin
    moving_t [Z_MAX-1:0] level;
    skip_prefix_s2 = lane_prefix(~select_s2_q);
    taken_s2 = lane_total(select_s2_q);
    for (int lane = 0; lane < Z_MAX; lane++) begin
      level[lane].valid = select_s2_q[lane];
      level[lane].skip = LANE_W'(skip_prefix_s2[lane]);
      level[lane].lane = LANE_W'(lane);
      level[lane].key = key_s2_q.lane[lane];
      level[lane].logical = logical_s2[lane];
    end
    for (int stage = 0; stage < EARLY_STEPS; stage++) begin
      moving_t [Z_MAX-1:0] next;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        next[lane] = level[lane];
        next[lane].valid = level[lane].valid && !level[lane].skip[stage];
        if (lane + (1 << stage) < Z_MAX) begin
          if (level[lane+(1<<stage)].valid && level[lane+(1<<stage)].skip[stage]) begin
            next[lane] = level[lane+(1<<stage)];
          end
        end
      end
      level = next;
    end
    moving_s2 = level;
  end

  // The slots that s3 writes are found here, from the record count that s3 will see, to keep
  // the count's adder and compares off the path through the append.
  assign base_s2 = tap_s2_valid ? kept_s2 : record_count_next;

  always_comb begin
    for (int slot = 0; slot < K_MAX; slot++) begin
      write_s2[slot] = ((OSD_COUNT_W + 1)'(slot) >= (OSD_COUNT_W + 1)'(base_s2))
                       && ((OSD_COUNT_W + 1)'(slot)
                           < (OSD_COUNT_W + 1)'(base_s2) + (OSD_COUNT_W + 1)'(OSD_COUNT_W'(taken_s2)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_s2_valid_q || tap_s2_valid) begin
      walk_col_s3_q <= walk_col_s2_q;
      taken_s3_q <= OSD_COUNT_W'(taken_s2);
      base_s3_q <= base_s2;
      write_s3_q <= write_s2;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        late_s3_q[lane].valid <= moving_s2[lane].valid;
        late_s3_q[lane].skip <= moving_s2[lane].skip[LANE_W-1:EARLY_STEPS];
        late_s3_q[lane].lane <= moving_s2[lane].lane;
        late_s3_q[lane].key <= moving_s2[lane].key;
        late_s3_q[lane].logical <= moving_s2[lane].logical;
      end
    end
  end

  always_comb begin
    late_t [Z_MAX-1:0] level;
    level = late_s3_q;
    for (int stage = 0; stage < LATE_STEPS; stage++) begin
      late_t [Z_MAX-1:0] next;
      int step;
      step = 1 << (EARLY_STEPS + stage);
      for (int lane = 0; lane < Z_MAX; lane++) begin
        next[lane] = level[lane];
        next[lane].valid = level[lane].valid && !level[lane].skip[stage];
        if (lane + step < Z_MAX) begin
          if (level[lane+step].valid && level[lane+step].skip[stage]) begin
            next[lane] = level[lane+step];
          end
        end
      end
      level = next;
    end
    for (int slot = 0; slot < COMPACT; slot++) begin
      packed_s3[slot].lane = level[slot].lane;
      packed_s3[slot].key = level[slot].key;
      packed_s3[slot].logical = level[slot].logical;
    end
  end

  // shift the packed records up to the first free slot; slots below it keep stale data and
  // are not written

  always_comb begin
    packed_t [K_MAX-1:0] level;
    level = '0;
    for (int slot = 0; slot < COMPACT; slot++) begin
      level[slot] = packed_s3[slot];
    end
    for (int stage = 0; stage < OSD_COUNT_W; stage++) begin
      if (base_s3_q[stage]) begin
        for (int slot = K_MAX - 1; slot >= (1 << stage); slot--) begin
          level[slot] = level[slot-(1<<stage)];
        end
      end
    end
    shifted_s3 = level;
    for (int slot = 0; slot < K_MAX; slot++) begin
      write_s3[slot] = (walk_s3_valid_q || update_s3.valid) && write_s3_q[slot];
    end
  end

  // Between passes the buffer holds the key store of the first walk. The threshold search
  // reads it at age 0, and the pass empties the buffer at age 2, before the first record.
  always_comb begin
    record_count_load = 1'b1;
    if (core_osd_tap_clear_i) begin
      record_count_next = '0;
    end else if (update_s3.valid) begin
      record_count_next = update_s3.total;
    end else if (pass_busy_q && (pass_age_q == AGE_W'(2))) begin
      record_count_next = '0;
    end else if (walk_s3_valid_q) begin
      record_count_next = record_count_q + taken_s3_q;
    end else begin
      record_count_load = 1'b0;
      record_count_next = record_count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q <= '0;
    end else if (record_count_load) begin
      record_count_q <= record_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < K_MAX; slot++) begin
      if (update_s3.valid && (OSD_COUNT_W'(slot) < update_s3.kept)) begin
        record_q[slot].key <= update_s3.kept_key[slot];
      end else if (write_s3[slot]) begin
        record_q[slot].col <= walk_col_s3_q;
        record_q[slot].lane <= shifted_s3[slot].lane;
        record_q[slot].key <= shifted_s3[slot].key;
        record_q[slot].logical <= shifted_s3[slot].logical;
      end
    end
  end

  always_comb begin
    store.count = record_count_q;
    for (int slot = 0; slot < K_MAX; slot++) begin
      store.slot[slot] = record_q[slot].key;
    end
  end

  // list positions and candidate groups
  assign rank_now = pass_busy_q && (pass_age_q == AGE_W'(pass_cols_q) + AGE_W'(RANK_AGE));
  assign issue_phase = pass_busy_q && (pass_age_q >= AGE_W'(pass_cols_q) + AGE_W'(ISSUE_AGE));
  assign issue_now = issue_phase && (issue_q < issue_total);
  assign issue_total = ISSUE_W'((pass_k_q + OSD_K_W'(OSD_GROUP - 1)) >> $clog2(OSD_GROUP));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else if (osd_select_start_i.valid || osd_select_abort_i) begin
      issue_q <= '0;
    end else if (issue_now) begin
      issue_q <= issue_q + 1'b1;
    end
  end

  imb_osd_rank u_rank (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .select_rank_records_i(record_q),
      .select_rank_count_i  (record_count_q),
      .select_rank_start_i  (rank_now),
      .select_rank_issue_i  (issue_now),
      .select_rank_group_i  (issue_q),
      .select_rank_clear_i  (osd_select_start_i.valid || osd_select_abort_i),
      .rank_select_group_o  (group_q)
  );

  assign select_build_group_o = group_q;

endmodule
