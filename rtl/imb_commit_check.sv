module imb_commit_check
  import imb_pkg::*;
#(
    parameter int unsigned ERROR_W = CERR_W
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             store_check_start_i,
    input  geometry_t                        store_check_geometry_i,
    input  row_slots_t   [       MB_MAX-1:0] store_check_rows_i,
    input  logic         [       NORM_W-1:0] store_check_norm_i,
    input  logic         [       ITER_W-1:0] store_check_iter_cap_i,
    input  logic         [LOGICAL_CNT_W-1:0] store_check_logicals_i,
    input  sliding_cfg_t                     store_check_sliding_i,
    // the accept limits of OSD are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  osd_cfg_t                         store_check_osd_i,
    // nor are the erasure prior and limit
    input  erasure_cfg_t                     store_check_erasure_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dem_cfg_t                         store_check_dem_i,
    input  bank_perm_t                       store_check_perm_i,
    output logic                             check_store_done_o,
    output logic         [      ERROR_W-1:0] check_store_error_o,

    // column view of the checked bank, one edge per DEM column and cycle
    output logic      [Z_MAX-1:0]                       check_store_view_write_o,
    output logic      [Z_MAX-1:0][DEM_EDGE_COUNT_W-1:0] check_store_view_index_o,
    output dem_edge_t [Z_MAX-1:0]                       check_store_view_edge_o
);

  localparam int unsigned COLS = 1 << COL_W;
  localparam int unsigned WEIGHT_W = $clog2(COL_WEIGHT_MAX + 2);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned WEIGHT_SUM_W =
      (WEIGHT_W > SLOT_COUNT_W) ? WEIGHT_W + 1 : SLOT_COUNT_W + 1;
  localparam int unsigned STEP_W = $clog2(2 * MB_MAX + 2);
  localparam int unsigned PERM_STEPS = MB_MAX * PERM_SLOTS;
  localparam logic [STEP_W-1:0] WALK_LAST = STEP_W'(MB_MAX);
  localparam logic [STEP_W-1:0] DEM_WALK_LAST = STEP_W'(PERM_STEPS + 1);
  localparam logic [DEM_EDGE_COUNT_W-1:0] EDGE_COUNT_SAT = '1;
  localparam int unsigned FRAMING_W = 2 * MB_W;
  localparam int unsigned FLAG_WORDS_W = MB_W + FB_W;
  localparam logic [WEIGHT_W-1:0] WEIGHT_SAT = '1;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_DECIDE
  } check_state_e;

  check_state_e                                            state_q;
  logic         [        STEP_W-1:0]                       step_q;
  row_slots_t                                              row_q;
  row_slots_t                                              row_selected;
  logic                                                    row_valid_q;
  logic                                                    row_active_q;
  logic                                                    row_commit_q;
  logic                                                    slot_col_error_q;
  logic                                                    slot_dup_error_q;
  logic                                                    shift_error_q;
  logic                                                    commit_mask_error_q;
  logic         [  FLAG_WORDS_W-1:0]                       flag_words_q;
  logic                                                    erasure_on_q;
  logic                                                    erasure_error_q;
  logic         [          COLS-1:0][        WEIGHT_W-1:0] weight_q;
  logic                                                    done_q;
  logic         [       ERROR_W-1:0]                       error_q;

  // DEM walk: slot select, inverse network, edge append
  logic                                                    dem_on_q;
  logic                                                    perm_load;
  perm_slot_t                                              perm_selected;
  logic                                                    perm_enable_selected;
  logic         [         Z_MAX-1:0]                       lanes_below_z;
  logic                                                    perm_valid_q;
  logic         [PERM_SETTING_W-1:0]                       perm_setting_q;
  logic         [         Z_MAX-1:0]                       perm_lanes_q;
  logic                                                    perm_high_q;
  logic         [         ROW_W-1:0]                       perm_row_q;
  logic                                                    perm_second_q;
  logic                                                    perm_commit_q;
  logic         [         Z_MAX-1:0][            LANE_W:0] net_data_in;
  logic         [         Z_MAX-1:0][            LANE_W:0] net_data_out;
  logic                                                    edge_valid_q;
  logic         [         Z_MAX-1:0]                       edge_connected_q;
  logic         [         Z_MAX-1:0][          LANE_W-1:0] edge_lane_q;
  logic                                                    edge_high_q;
  logic         [         ROW_W-1:0]                       edge_row_q;
  logic                                                    edge_second_q;
  logic                                                    edge_commit_q;
  logic         [         Z_MAX-1:0]                       pair_connected_q;
  logic         [         Z_MAX-1:0][          LANE_W-1:0] pair_lane_q;
  logic         [         Z_MAX-1:0][DEM_EDGE_COUNT_W-1:0] edge_count_q;
  logic         [         Z_MAX-1:0]                       column_beyond_nx;
  logic         [         Z_MAX-1:0]                       column_pair;
  logic         [         Z_MAX-1:0]                       column_uncommitted;
  logic                                                    dem_connect_error_q;
  logic                                                    dem_pair_error_q;
  logic                                                    dem_sliding_error_q;
  logic                                                    dem_weight_error;
  logic                                                    dem_source_error;
  logic                                                    check_clear;

  logic                                                    walk_last;
  logic                                                    row_load;
  logic                                                    row_col_error;
  logic                                                    row_dup_error;
  logic                                                    row_shift_error;
  logic                                                    row_mask_error;
  logic         [          COLS-1:0][        WEIGHT_W-1:0] weight_d;
  logic                                                    weight_error;
  logic                                                    geometry_error;
  logic                                                    framing_error;
  logic                                                    iter_cap_error;
  logic                                                    decode_error;
  logic                                                    sliding_error;
  logic                                                    osd_error;
  logic                                                    source_error;
  logic         [       ERROR_W-1:0]                       error_d;
  logic         [     FRAMING_W-1:0]                       framing_beats;
  logic         [     FRAMING_W-1:0]                       commit_beats;
  logic         [          COLS-1:0]                       commit_mask;
  geometry_t                                               geometry;

  assign geometry    = store_check_geometry_i;
  assign commit_mask = COLS'(store_check_sliding_i.commit_mask);
  assign walk_last   = (step_q == (dem_on_q ? DEM_WALK_LAST : WALK_LAST));
  assign check_clear = store_check_start_i && (state_q == CHECK_IDLE);
  assign row_load    = (state_q == CHECK_WALK) && (step_q < STEP_W'(MB_MAX));

  // walk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CHECK_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        CHECK_IDLE: begin
          if (store_check_start_i) begin
            state_q <= CHECK_WALK;
            step_q  <= '0;
          end
        end
        CHECK_WALK: begin
          step_q <= step_q + STEP_W'(1);
          if (walk_last) begin
            state_q <= CHECK_DECIDE;
          end
        end
        CHECK_DECIDE: begin
          state_q <= CHECK_IDLE;
        end
        default: begin
          state_q <= CHECK_IDLE;
        end
      endcase
    end
  end

  // One block-row per cycle. An enabled permutation position is never a circulant slot, so the
  // slot rules skip it whatever NX holds.
  always_comb begin
    row_selected = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      if (int'(step_q) == row) begin
        row_selected = store_check_rows_i[row];
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          if (store_check_dem_i.perm_enable[row][slot]) begin
            row_selected[PERM_FIRST_SLOT+slot].valid = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= row_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      row_active_q <= 1'b0;
      row_commit_q <= 1'b0;
    end else if (row_load) begin
      row_q <= row_selected;
      row_active_q <= (MB_W'(step_q) < geometry.mb);
      row_commit_q <= (FRAMING_W'(step_q) < commit_beats);
    end
  end

  // slot rules of the loaded row
  always_comb begin
    row_col_error   = 1'b0;
    row_dup_error   = 1'b0;
    row_shift_error = 1'b0;
    row_mask_error  = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (row_q[slot].valid) begin
        if (NB_W'(row_q[slot].col) >= geometry.nb) begin
          row_col_error = 1'b1;
        end else if (!commit_mask[row_q[slot].col]) begin
          row_mask_error = 1'b1;
        end
        if (Z_W'(row_q[slot].shift) >= geometry.z) begin
          row_shift_error = 1'b1;
        end
        for (int other = slot + 1; other < SLOTS; other++) begin
          if (row_q[other].valid && (row_q[other].col == row_q[slot].col)) begin
            row_dup_error = 1'b1;
          end
        end
      end
    end
  end

  // column weights, saturating
  always_comb begin
    for (int col = 0; col < COLS; col++) begin
      logic [SLOT_COUNT_W-1:0] named;
      logic [WEIGHT_SUM_W-1:0] sum;
      named = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (row_q[slot].valid && (row_q[slot].col == COL_W'(col))) begin
          named = named + SLOT_COUNT_W'(1);
        end
      end
      sum = WEIGHT_SUM_W'(weight_q[col]) + WEIGHT_SUM_W'(named);
      weight_d[col] = (sum > WEIGHT_SUM_W'(WEIGHT_SAT)) ? WEIGHT_SAT : WEIGHT_W'(sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_col_error_q <= 1'b0;
      slot_dup_error_q <= 1'b0;
      shift_error_q <= 1'b0;
      weight_q <= '0;
    end else if (check_clear) begin
      slot_col_error_q <= 1'b0;
      slot_dup_error_q <= 1'b0;
      shift_error_q <= 1'b0;
      weight_q <= '0;
    end else if (row_valid_q && row_active_q) begin
      slot_col_error_q <= slot_col_error_q | row_col_error;
      slot_dup_error_q <= slot_dup_error_q | row_dup_error;
      shift_error_q <= shift_error_q | row_shift_error;
      weight_q <= weight_d;
    end
  end

  // The commit mask rule takes the block-rows below C x BPR, also those at or above MB. A slot
  // naming a column at or above NB needs no mask bit, and a column past NB_MAX reads as clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_mask_error_q <= 1'b0;
    end else if (check_clear) begin
      commit_mask_error_q <= 1'b0;
    end else if (row_valid_q && row_commit_q) begin
      commit_mask_error_q <= commit_mask_error_q | row_mask_error;
    end
  end

  // Rule 10 is split over the walk to keep the product and the compare on separate paths.
  // ROUNDS x FB is registered at step 0 and the sources are compared at the last step.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_words_q <= '0;
      erasure_on_q <= 1'b0;
    end else if ((state_q == CHECK_WALK) && (step_q == '0)) begin
      flag_words_q <= FLAG_WORDS_W'(geometry.rounds)
                      * FLAG_WORDS_W'(store_check_erasure_i.flag_beats);
      erasure_on_q <= (store_check_erasure_i.flag_beats != '0);
    end
  end

  always_comb begin
    source_error = 1'b0;
    for (int col = 0; col < NB_MAX; col++) begin
      if ((NB_W'(col) < geometry.nb) && store_check_erasure_i.source[col].enable
          && (FLAG_WORDS_W'(store_check_erasure_i.source[col].word) >= flag_words_q)) begin
        source_error = 1'b1;
      end
    end
    if (dem_source_error) begin
      source_error = 1'b1;
    end
  end

  assign dem_source_error = dem_on_q && store_check_dem_i.source.enable
                            && (FLAG_WORDS_W'(store_check_dem_i.source.word) >= flag_words_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erasure_error_q <= 1'b0;
    end else if ((state_q == CHECK_WALK) && walk_last) begin
      erasure_error_q <= erasure_on_q && ((flag_words_q > FLAG_WORDS_W'(FW_MAX)) || source_error);
    end
  end

  // DEM walk, one permutation slot per cycle in slot order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dem_on_q <= 1'b0;
    end else if (check_clear) begin
      dem_on_q <= (store_check_dem_i.nx != '0);
    end
  end

  assign perm_load = (state_q == CHECK_WALK) && dem_on_q && (step_q < STEP_W'(PERM_STEPS));

  always_comb begin
    perm_selected = '0;
    perm_enable_selected = 1'b0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < PERM_SLOTS; slot++) begin
        if (int'(step_q) == PERM_SLOTS * row + slot) begin
          perm_selected = store_check_perm_i[row][slot];
          perm_enable_selected = store_check_dem_i.perm_enable[row][slot]
                                 && (MB_W'(row) < geometry.mb);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      lanes_below_z[lane] = (Z_W'(lane) < geometry.z);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_valid_q <= 1'b0;
    end else begin
      perm_valid_q <= perm_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_setting_q <= '0;
      perm_lanes_q <= '0;
      perm_high_q <= 1'b0;
      perm_row_q <= '0;
      perm_second_q <= 1'b0;
      perm_commit_q <= 1'b0;
    end else if (perm_load) begin
      perm_setting_q <= perm_selected.setting;
      perm_lanes_q <= {Z_MAX{perm_enable_selected}} & perm_selected.mask & lanes_below_z;
      perm_high_q <= perm_enable_selected && ((perm_selected.mask & ~lanes_below_z) != '0);
      perm_row_q <= ROW_W'(step_q >> 1);
      perm_second_q <= step_q[0];
      perm_commit_q <= (FRAMING_W'(step_q >> 1) < commit_beats);
    end
  end

  // Check lane i enters the inverse network with its index and connection, so output lane j
  // names the check lane of DEM column j.
  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      net_data_in[lane] = {LANE_W'(lane), perm_lanes_q[lane]};
    end
  end

  imb_benes #(
      .INVERSE(1'b1),
      .WIDTH  (LANE_W + 1)
  ) u_edge_net (
      .setting_i(perm_setting_q),
      .data_i   (net_data_in),
      .data_o   (net_data_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q <= 1'b0;
    end else begin
      edge_valid_q <= perm_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_connected_q <= '0;
      edge_lane_q <= '0;
      edge_high_q <= 1'b0;
      edge_row_q <= '0;
      edge_second_q <= 1'b0;
      edge_commit_q <= 1'b0;
    end else if (perm_valid_q) begin
      for (int column = 0; column < Z_MAX; column++) begin
        edge_connected_q[column] <= net_data_out[column][0];
        edge_lane_q[column] <= net_data_out[column][LANE_W:1];
      end
      edge_high_q <= perm_high_q;
      edge_row_q <= perm_row_q;
      edge_second_q <= perm_second_q;
      edge_commit_q <= perm_commit_q;
    end
  end

  // edge rules per DEM column
  always_comb begin
    for (int column = 0; column < Z_MAX; column++) begin
      column_beyond_nx[column] = edge_connected_q[column]
                                 && (NX_W'(column) >= store_check_dem_i.nx);
      column_pair[column] = edge_second_q && edge_connected_q[column] && pair_connected_q[column]
                            && (pair_lane_q[column] == edge_lane_q[column]);
      column_uncommitted[column] = edge_commit_q && edge_connected_q[column]
                                   && (NX_W'(column) < store_check_dem_i.nx)
                                   && !store_check_dem_i.commit_mask[column];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_connected_q <= '0;
      pair_lane_q <= '0;
    end else if (edge_valid_q && !edge_second_q) begin
      pair_connected_q <= edge_connected_q;
      pair_lane_q <= edge_lane_q;
    end
  end

  for (genvar column = 0; column < Z_MAX; column++) begin : g_edge_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_count_q[column] <= '0;
      end else if (check_clear) begin
        edge_count_q[column] <= '0;
      end else if (edge_valid_q && edge_connected_q[column]
                   && (edge_count_q[column] != EDGE_COUNT_SAT)) begin
        edge_count_q[column] <= edge_count_q[column] + DEM_EDGE_COUNT_W'(1);
      end
    end

    assign check_store_view_write_o[column] = edge_valid_q && edge_connected_q[column]
        && (edge_count_q[column] < DEM_EDGE_COUNT_W'(COL_WEIGHT_MAX));
    assign check_store_view_index_o[column] = edge_count_q[column];
    assign check_store_view_edge_o[column].valid = 1'b1;
    assign check_store_view_edge_o[column].row = edge_row_q;
    assign check_store_view_edge_o[column].lane = edge_lane_q[column];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dem_connect_error_q <= 1'b0;
      dem_pair_error_q <= 1'b0;
      dem_sliding_error_q <= 1'b0;
    end else if (check_clear) begin
      dem_connect_error_q <= 1'b0;
      dem_pair_error_q <= 1'b0;
      dem_sliding_error_q <= 1'b0;
    end else if (edge_valid_q) begin
      dem_connect_error_q <= dem_connect_error_q || edge_high_q || (column_beyond_nx != '0);
      dem_pair_error_q <= dem_pair_error_q || (column_pair != '0);
      dem_sliding_error_q <= dem_sliding_error_q || (column_uncommitted != '0);
    end
  end

  always_comb begin
    dem_weight_error = 1'b0;
    for (int column = 0; column < Z_MAX; column++) begin
      if (edge_count_q[column] > DEM_EDGE_COUNT_W'(COL_WEIGHT_MAX)) begin
        dem_weight_error = 1'b1;
      end
    end
  end

  // bank-wide rules
  always_comb begin
    weight_error = 1'b0;
    for (int col = 0; col < COLS; col++) begin
      if (weight_q[col] > WEIGHT_W'(COL_WEIGHT_MAX)) begin
        weight_error = 1'b1;
      end
    end
  end

  assign framing_beats = FRAMING_W'(geometry.rounds) * FRAMING_W'(geometry.beats_per_round);
  assign commit_beats = FRAMING_W'(store_check_sliding_i.commit_rounds)
                        * FRAMING_W'(geometry.beats_per_round);

  assign geometry_error = (geometry.mb == '0) || (int'(geometry.mb) > int'(MB_MAX))
                          || (geometry.nb == '0) || (int'(geometry.nb) > int'(NB_MAX))
                          || (geometry.z < Z_W'(2)) || (int'(geometry.z) > int'(Z_MAX));
  assign framing_error = (geometry.rounds == '0) || (geometry.beats_per_round == '0)
                         || (framing_beats != FRAMING_W'(geometry.mb));
  assign iter_cap_error = (store_check_iter_cap_i == '0)
                          || (store_check_iter_cap_i > ITER_W'(ITER_CAP_MAX));
  assign decode_error = (store_check_norm_i == '0) || (store_check_norm_i > NORM_W'(16))
                        || (store_check_logicals_i > LOGICAL_CNT_W'(LOGICALS));
  assign sliding_error = store_check_sliding_i.enable
                         && ((geometry.rounds < MB_W'(2))
                             || (store_check_sliding_i.commit_rounds == '0)
                             || (store_check_sliding_i.commit_rounds >= geometry.rounds)
                             || commit_mask_error_q);
  assign osd_error = store_check_osd_i.enable
                     && ((store_check_osd_i.k == '0) || (int'(store_check_osd_i.k) > int'(K_MAX))
                         || (store_check_osd_i.order > OSD_ORDER_W'(OSD_ORDER_MAX)));

  always_comb begin
    error_d = '0;
    error_d[CERR_GEOMETRY] = geometry_error;
    error_d[CERR_FRAMING] = framing_error;
    error_d[CERR_SLOT_COL] = slot_col_error_q;
    error_d[CERR_SLOT_DUP] = slot_dup_error_q;
    error_d[CERR_SHIFT] = shift_error_q;
    error_d[CERR_COL_WEIGHT] = weight_error;
    error_d[CERR_ITER_CAP] = iter_cap_error;
    error_d[CERR_DECODE] = decode_error;
    error_d[CERR_SLIDING] = sliding_error;
    error_d[CERR_OSD] = osd_error;
    error_d[CERR_ERASURE] = erasure_error_q;
    error_d[CERR_DEM_CONNECT] = dem_on_q
                                && ((int'(store_check_dem_i.nx) > int'(Z_MAX)) || dem_connect_error_q);
    error_d[CERR_DEM_WEIGHT] = dem_on_q && (dem_pair_error_q || dem_weight_error);
    error_d[CERR_DEM_SLIDING] = dem_on_q && store_check_sliding_i.enable && dem_sliding_error_q;
  end

  // verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (state_q == CHECK_DECIDE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (state_q == CHECK_DECIDE) begin
      error_q <= error_d;
    end
  end

  assign check_store_done_o  = done_q;
  assign check_store_error_o = error_q;

endmodule
