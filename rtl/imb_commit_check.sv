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
    output logic                             check_store_done_o,
    output logic         [      ERROR_W-1:0] check_store_error_o
);

  localparam int unsigned COLS = 1 << COL_W;
  localparam int unsigned WEIGHT_W = $clog2(COL_WEIGHT_MAX + 2);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned WEIGHT_SUM_W =
      (WEIGHT_W > SLOT_COUNT_W) ? WEIGHT_W + 1 : SLOT_COUNT_W + 1;
  localparam int unsigned STEP_W = $clog2(MB_MAX + 1);
  localparam int unsigned FRAMING_W = 2 * MB_W;
  localparam int unsigned FLAG_WORDS_W = MB_W + FB_W;
  localparam logic [WEIGHT_W-1:0] WEIGHT_SAT = '1;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_WALK,
    CHECK_DECIDE
  } check_state_e;

  check_state_e                                  state_q;
  logic         [      STEP_W-1:0]               step_q;
  row_slots_t                                    row_q;
  row_slots_t                                    row_selected;
  logic                                          row_valid_q;
  logic                                          row_active_q;
  logic                                          row_commit_q;
  logic                                          slot_col_error_q;
  logic                                          slot_dup_error_q;
  logic                                          shift_error_q;
  logic                                          commit_mask_error_q;
  logic         [FLAG_WORDS_W-1:0]               flag_words_q;
  logic                                          erasure_on_q;
  logic                                          erasure_error_q;
  logic         [        COLS-1:0][WEIGHT_W-1:0] weight_q;
  logic                                          done_q;
  logic         [     ERROR_W-1:0]               error_q;

  logic                                          walk_last;
  logic                                          row_load;
  logic                                          row_col_error;
  logic                                          row_dup_error;
  logic                                          row_shift_error;
  logic                                          row_mask_error;
  logic         [        COLS-1:0][WEIGHT_W-1:0] weight_d;
  logic                                          weight_error;
  logic                                          geometry_error;
  logic                                          framing_error;
  logic                                          iter_cap_error;
  logic                                          decode_error;
  logic                                          sliding_error;
  logic                                          osd_error;
  logic                                          source_error;
  logic         [     ERROR_W-1:0]               error_d;
  logic         [   FRAMING_W-1:0]               framing_beats;
  logic         [   FRAMING_W-1:0]               commit_beats;
  logic         [        COLS-1:0]               commit_mask;
  geometry_t                                     geometry;

  assign geometry    = store_check_geometry_i;
  assign commit_mask = COLS'(store_check_sliding_i.commit_mask);
  assign walk_last   = (step_q == STEP_W'(MB_MAX));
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

  // one block-row per cycle
  always_comb begin
    row_selected = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      if (int'(step_q) == row) begin
        row_selected = store_check_rows_i[row];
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
    end else if (store_check_start_i && (state_q == CHECK_IDLE)) begin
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
    end else if (store_check_start_i && (state_q == CHECK_IDLE)) begin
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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erasure_error_q <= 1'b0;
    end else if ((state_q == CHECK_WALK) && walk_last) begin
      erasure_error_q <= erasure_on_q && ((flag_words_q > FLAG_WORDS_W'(FW_MAX)) || source_error);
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
