module imb_posterior_sva
  import imb_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                core_post_init_valid_i,
  input logic        [ COL_W-1:0]            core_post_init_col_i,
  input post_word_t                          core_post_init_word_i,
  input logic        [ SLOTS-1:0][COL_W-1:0] core_post_read_col_i,
  input post_word_t  [ SLOTS-1:0]            post_core_read_word_o,
  input logic                                core_post_wb_valid_i,
  input logic        [ SLOTS-1:0]            core_post_wb_slot_valid_i,
  input logic        [ SLOTS-1:0][COL_W-1:0] core_post_wb_col_i,
  input delta_word_t [ SLOTS-1:0]            core_post_wb_delta_i,
  input logic                                post_core_wb_flip_o,
  input logic        [ COL_W-1:0]            conf_post_col_i,
  input post_word_t                          post_conf_word_o,
  input post_word_t  [NB_MAX-1:0]            post_q,
  input logic        [PERM_SLOTS-1:0]        core_post_dem_wb_slot_i,
  input lane_mask_t                          core_post_dem_lanes_i,
  input lane_mask_t                          core_post_read_dem_keep_i,
  input post_word_t                          dem_q
);

  localparam int unsigned CALC_W = POST_W + 2;
  localparam post_t POST_NEG_FULL = {1'b1, {(POST_W - 1) {1'b0}}};

  logic       [NB_MAX-1:0] col_loaded_q;
  logic       [NB_MAX-1:0] init_hit;
  post_word_t              init_expected;
  post_word_t [NB_MAX-1:0] wb_expected_s4;
  logic                    flip_expected_s4;
  logic                    flip_known_s4;
  logic       [NB_MAX-1:0] col_neg_full;
  post_word_t [NB_MAX-1:0] post_model_q;
  logic                    dem_init_hit;
  logic                    dem_loaded_q;
  logic                    dem_neg_full;
  post_word_t              dem_keep_word;
  post_word_t              dem_expected_s4;
  post_word_t              dem_model_q;
  logic                    model_valid_q;

  // four-state arithmetic, so an unknown lane stays unknown in the reference
  function automatic post_t clamp(logic signed [CALC_W-1:0] value);
    if (value > CALC_W'(POST_MAX)) begin
      return post_t'(POST_MAX);
    end
    if (value < -CALC_W'(POST_MAX)) begin
      return -post_t'(POST_MAX);
    end
    return post_t'(value);
  endfunction

  logic flip_circulant_s4;

  // reference write-back
  always_comb begin
    flip_circulant_s4 = 1'b0;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      init_expected[lane] = clamp(CALC_W'(core_post_init_word_i[lane]));
    end
    for (int col = 0; col < NB_MAX; col++) begin
      init_hit[col] = core_post_init_valid_i && (core_post_init_col_i == COL_W'(col));
      wb_expected_s4[col] = post_q[col];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (core_post_wb_valid_i && core_post_wb_slot_valid_i[slot]
            && (core_post_wb_col_i[slot] == COL_W'(col)) && !init_hit[col]) begin
          for (int lane = 0; lane < Z_MAX; lane++) begin
            wb_expected_s4[col][lane] =
              clamp(CALC_W'(post_q[col][lane]) + CALC_W'(core_post_wb_delta_i[slot][lane]));
            flip_circulant_s4 = flip_circulant_s4
                              | (post_q[col][lane][POST_W-1] ^ wb_expected_s4[col][lane][POST_W-1]);
          end
        end
      end
    end
  end

  // DEM word: one saturation for the posterior and both deltas
  always_comb begin
    dem_init_hit = core_post_init_valid_i && (core_post_init_col_i == COL_W'(DEM_COL));
    dem_expected_s4 = dem_q;
    flip_expected_s4 = flip_circulant_s4;
    if (core_post_wb_valid_i && (core_post_dem_wb_slot_i != '0) && !dem_init_hit) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        logic signed [CALC_W-1:0] sum;
        sum = CALC_W'(dem_q[lane]);
        for (int k = 0; k < PERM_SLOTS; k++) begin
          if (core_post_dem_wb_slot_i[k]) begin
            sum = sum + CALC_W'(core_post_wb_delta_i[PERM_FIRST_SLOT+k][lane]);
          end
        end
        dem_expected_s4[lane] = clamp(sum);
        flip_expected_s4 = flip_expected_s4
                         | (core_post_dem_lanes_i[lane]
                            & (dem_q[lane][POST_W-1] ^ dem_expected_s4[lane][POST_W-1]));
      end
    end
  end

  assign flip_known_s4 = !$isunknown(flip_expected_s4);

  // lanes outside the symmetric range
  always_comb begin
    for (int col = 0; col < NB_MAX; col++) begin
      col_neg_full[col] = 1'b0;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        col_neg_full[col] = col_neg_full[col] | (post_q[col][lane] === POST_NEG_FULL);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      dem_keep_word[lane] = core_post_read_dem_keep_i[lane] ? dem_q[lane] : '0;
    end
  end

  always_comb begin
    dem_neg_full = 1'b0;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      dem_neg_full = dem_neg_full | (dem_q[lane] === POST_NEG_FULL);
    end
  end

  // columns written since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_loaded_q  <= '0;
      dem_loaded_q  <= 1'b0;
      model_valid_q <= 1'b0;
    end else begin
      col_loaded_q  <= col_loaded_q | init_hit;
      dem_loaded_q  <= dem_loaded_q | dem_init_hit;
      model_valid_q <= 1'b1;
    end
  end

  // The model runs through reset too, because the posterior flops keep
  // their contents there.
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < NB_MAX; col++) begin
      post_model_q[col] <= init_hit[col] ? init_expected : wb_expected_s4[col];
    end
    dem_model_q <= dem_init_hit ? init_expected : dem_expected_s4;
  end

  // interface rules
  a_init_col_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_post_init_valid_i |-> core_post_init_col_i <= COL_W'(DEM_COL))
  else $error("posterior: initialization column out of range");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_wb_col_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_post_wb_valid_i && core_post_wb_slot_valid_i[slot]
      |-> core_post_wb_col_i[slot] < COL_W'(NB_MAX))
    else $error("posterior: write-back slot %0d column out of range", slot);

    a_wb_col_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_post_wb_valid_i && core_post_wb_slot_valid_i[slot]
      && (core_post_wb_col_i[slot] < COL_W'(NB_MAX))
      |-> col_loaded_q[core_post_wb_col_i[slot]])
    else $error("posterior: write-back slot %0d to a column never initialized", slot);

    a_init_wb_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_post_init_valid_i && core_post_wb_valid_i && core_post_wb_slot_valid_i[slot]
      |-> core_post_wb_col_i[slot] != core_post_init_col_i)
    else $error("posterior: write-back slot %0d meets the column being initialized", slot);

    for (genvar other = slot + 1; other < SLOTS; other++) begin : g_other
      a_wb_cols_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_post_wb_valid_i && core_post_wb_slot_valid_i[slot]
        && core_post_wb_slot_valid_i[other]
        |-> core_post_wb_col_i[slot] != core_post_wb_col_i[other])
      else $error("posterior: write-back slots %0d and %0d name one column", slot, other);
    end

    a_read_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_post_read_col_i[slot] < COL_W'(NB_MAX)
      |-> post_core_read_word_o[slot] === post_q[core_post_read_col_i[slot]])
    else $error("posterior: crossbar slot %0d returned the wrong column", slot);

    a_read_dem :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_post_read_col_i[slot] == COL_W'(DEM_COL) |-> post_core_read_word_o[slot] === dem_keep_word)
    else $error("posterior: crossbar slot %0d did not return the DEM word", slot);

    a_read_past_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_post_read_col_i[slot] > COL_W'(DEM_COL) |-> post_core_read_word_o[slot] === '0)
    else $error("posterior: crossbar slot %0d past the last column is not zero", slot);
  end

  a_conf_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_post_col_i < COL_W'(NB_MAX) |-> post_conf_word_o === post_q[conf_post_col_i])
  else $error("posterior: confidence read returned the wrong column");

  a_conf_dem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_post_col_i == COL_W'(DEM_COL) |-> post_conf_word_o === dem_q)
  else $error("posterior: confidence read did not return the DEM word");

  a_conf_past_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_post_col_i > COL_W'(DEM_COL) |-> post_conf_word_o === '0)
  else $error("posterior: confidence read past the last column is not zero");

  // storage updates
  for (genvar col = 0; col < NB_MAX; col++) begin : g_col
    a_update :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      model_valid_q |-> post_q[col] === post_model_q[col])
    else $error("posterior: column %0d does not hold its expected value", col);

    a_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_loaded_q[col] |-> !col_neg_full[col])
    else $error("posterior: column %0d holds -128", col);
  end

  a_dem_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_valid_q |-> dem_q === dem_model_q)
  else $error("posterior: the DEM word does not hold its expected value");

  a_dem_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dem_loaded_q |-> !dem_neg_full)
  else $error("posterior: the DEM word holds -128");

  // hard-decision flips
  a_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flip_known_s4 |-> post_core_wb_flip_o == flip_expected_s4)
  else $error("posterior: write-back flip flag is wrong");

  a_flip_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !core_post_wb_valid_i |-> !post_core_wb_flip_o)
  else $error("posterior: flip flag without a write-back");

endmodule
