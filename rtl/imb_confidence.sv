module imb_confidence
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  conf_start_t              core_conf_start_i,
    output conf_result_t             conf_core_result_o,
    output logic         [COL_W-1:0] conf_core_post_col_o,
    input  post_word_t               core_conf_post_word_i,
    output logic                     conf_osd_tap_valid_o,

    output table_req_t                     conf_store_support_req_o,
    input  logic       [SUPPORT_ROW_W-1:0] store_conf_support_rdata_i
);

  // lanes are reduced in groups of eight in the first stage, groups in the second
  localparam int unsigned GROUP_LANES = (Z_MAX < 8) ? Z_MAX : 8;
  localparam int unsigned GROUPS = (Z_MAX + GROUP_LANES - 1) / GROUP_LANES;
  localparam int unsigned TREE_INPUTS = (LOGICALS > GROUP_LANES) ? LOGICALS : GROUP_LANES;
  localparam int unsigned MIN_TREE = 1 << $clog2((GROUPS > TREE_INPUTS) ? GROUPS : TREE_INPUTS);
  localparam int unsigned COLS = 1 << COL_W;

  typedef logic [CONF_W-1:0] mag_t;
  typedef logic [Z_MAX-1:0] support_word_t;

  // one tree for every width, padded inputs of 127 fold away in synthesis
  function automatic mag_t min_of(input mag_t [MIN_TREE-1:0] values);
    mag_t [MIN_TREE-1:0] level;
    level = values;
    for (int width = MIN_TREE >> 1; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i+1] < level[2*i]) ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  // pass control
  logic                                          walk_active_q;
  logic          [        COL_W-1:0]             walk_col_q;
  logic          [         NB_W-1:0]             walk_nb_q;
  logic                                          walk_dem_q;
  logic                                          walk_bank_q;
  logic                                          walk_circulant_last;
  logic                                          walk_last;
  logic                                          walk_issue;
  logic          [        COL_W-1:0]             walk_issue_col;
  logic                                          walk_issue_last;
  logic                                          walk_issue_bank;
  logic                                          walk_issue_used;
  logic          [LOGICAL_CNT_W-1:0]             pass_logicals_q;
  support_word_t                                 pass_lane_valid_q;
  support_word_t                                 pass_dem_mask_q;
  logic          [         COLS-1:0]             pass_col_mask_q;

  // stage 1: posterior word aligned with the support row
  logic                                          conf_s1_valid_q;
  logic                                          conf_s1_last_q;
  logic                                          conf_s1_used_q;
  logic                                          conf_s1_dem_q;
  post_word_t                                    post_word_s1_q;
  support_word_t                                 lane_valid_s1;
  support_word_t                                 hard_s1;
  mag_t          [        Z_MAX-1:0]             mag_s1;

  // stage 2: per-group minima and parities
  logic                                          conf_s2_valid_q;
  logic                                          conf_s2_last_q;
  logic                                          conf_s2_used_q;
  mag_t          [     LOGICALS-1:0][GROUPS-1:0] group_min_s2_q;
  logic          [     LOGICALS-1:0][GROUPS-1:0] group_parity_s2_q;
  mag_t          [     LOGICALS-1:0][GROUPS-1:0] group_min_s1;
  logic          [     LOGICALS-1:0][GROUPS-1:0] group_parity_s1;

  // stage 3: running minima and parities over the pass
  logic                                          conf_s3_done_q;
  mag_t          [     LOGICALS-1:0]             logical_min_s3_q;
  logic          [     LOGICALS-1:0]             logical_parity_s3_q;
  mag_t          [     LOGICALS-1:0]             column_min_s2;
  logic          [     LOGICALS-1:0]             column_parity_s2;

  // result
  conf_result_t                                  result_q;
  logic          [     LOGICALS-1:0]             logical_loaded;
  mag_t          [     MIN_TREE-1:0]             loaded_min_s3;

  // walk block-columns, the first in the start cycle, then the DEM word
  assign walk_circulant_last = (NB_W'(walk_col_q) + 1'b1 >= walk_nb_q);
  assign walk_last = walk_circulant_last && (!walk_dem_q || (walk_col_q == COL_W'(DEM_COL)));

  always_comb begin
    if (core_conf_start_i.valid) begin
      walk_issue = (core_conf_start_i.nb != '0) || core_conf_start_i.dem;
      walk_issue_col = (core_conf_start_i.nb != '0) ? '0 : COL_W'(DEM_COL);
      walk_issue_last = core_conf_start_i.dem ? (core_conf_start_i.nb == '0) : (core_conf_start_i.nb <= NB_W'(1));
      walk_issue_bank = core_conf_start_i.bank;
      walk_issue_used = (core_conf_start_i.nb != '0) ? core_conf_start_i.col_mask[0] : 1'b1;
    end else begin
      walk_issue = walk_active_q;
      walk_issue_col = walk_col_q;
      walk_issue_last = walk_last;
      walk_issue_bank = walk_bank_q;
      walk_issue_used = pass_col_mask_q[walk_col_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_col_q <= '0;
      walk_nb_q <= '0;
      walk_dem_q <= 1'b0;
      walk_bank_q <= 1'b0;
      pass_logicals_q <= '0;
      pass_col_mask_q <= '0;
    end else begin
      if (core_conf_start_i.valid) begin
        walk_active_q <= (core_conf_start_i.nb > NB_W'(1)) || (core_conf_start_i.dem && (core_conf_start_i.nb != '0));
        walk_col_q <= (core_conf_start_i.nb > NB_W'(1)) ? COL_W'(1) : COL_W'(DEM_COL);
        walk_nb_q <= core_conf_start_i.nb;
        walk_dem_q <= core_conf_start_i.dem;
        walk_bank_q <= core_conf_start_i.bank;
        pass_logicals_q <= core_conf_start_i.logicals;
        pass_col_mask_q <= COLS'(core_conf_start_i.col_mask);
        pass_col_mask_q[DEM_COL] <= core_conf_start_i.dem;
      end else if (walk_active_q) begin
        walk_active_q <= !walk_last;
        walk_col_q <= walk_circulant_last ? COL_W'(DEM_COL) : walk_col_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_lane_valid_q <= '0;
      pass_dem_mask_q   <= '0;
    end else if (core_conf_start_i.valid) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        pass_lane_valid_q[lane] <= (Z_W'(lane) < core_conf_start_i.z);
      end
      pass_dem_mask_q <= core_conf_start_i.dem_mask;
    end
  end

  // Every pass reads block-columns 0 to nb-1 in order, masked ones included, and then the DEM
  // word, so the post-processor can count keys over all of them from this tap.
  assign conf_core_post_col_o = walk_issue_col;
  assign conf_osd_tap_valid_o = walk_issue;

  always_comb begin
    conf_store_support_req_o = '0;
    conf_store_support_req_o.valid = walk_issue;
    conf_store_support_req_o.bank = walk_issue_bank;
    conf_store_support_req_o.col = walk_issue_col;
  end

  // register the posterior word to meet the support read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_s1_valid_q <= 1'b0;
      conf_s1_last_q  <= 1'b0;
      conf_s1_used_q  <= 1'b0;
      conf_s1_dem_q   <= 1'b0;
    end else begin
      conf_s1_valid_q <= walk_issue;
      conf_s1_last_q  <= walk_issue_last;
      conf_s1_used_q  <= walk_issue_used;
      conf_s1_dem_q   <= walk_issue && (walk_issue_col == COL_W'(DEM_COL));
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_issue) begin
      post_word_s1_q <= core_conf_post_word_i;
    end
  end

  // the DEM word counts its masked lanes, at and above Z included
  assign lane_valid_s1 = conf_s1_dem_q ? pass_dem_mask_q : pass_lane_valid_q;

  // magnitudes and hard decisions
  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      hard_s1[lane] = post_word_s1_q[lane][POST_W-1];
      mag_s1[lane] = hard_s1[lane] ? CONF_W'(-post_word_s1_q[lane]) : CONF_W'(post_word_s1_q[lane]);
    end
  end

  // group minima and parities
  always_comb begin
    for (int logical = 0; logical < LOGICALS; logical++) begin
      for (int group = 0; group < GROUPS; group++) begin
        mag_t [MIN_TREE-1:0] masked;
        logic parity;
        masked = '1;
        parity = 1'b0;
        for (int offset = 0; offset < GROUP_LANES; offset++) begin
          if (group * GROUP_LANES + offset < Z_MAX) begin
            if (store_conf_support_rdata_i[logical*Z_MAX+group*GROUP_LANES+offset]
                && lane_valid_s1[group*GROUP_LANES+offset]) begin
              masked[offset] = mag_s1[group*GROUP_LANES+offset];
              parity = parity ^ hard_s1[group*GROUP_LANES+offset];
            end
          end
        end
        group_min_s1[logical][group] = min_of(masked);
        group_parity_s1[logical][group] = parity;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_s2_valid_q <= 1'b0;
      conf_s2_last_q  <= 1'b0;
      conf_s2_used_q  <= 1'b0;
    end else begin
      conf_s2_valid_q <= conf_s1_valid_q && !core_conf_start_i.valid;
      conf_s2_last_q  <= conf_s1_last_q;
      conf_s2_used_q  <= conf_s1_used_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (conf_s1_valid_q) begin
      group_min_s2_q <= group_min_s1;
      group_parity_s2_q <= group_parity_s1;
    end
  end

  // column minima and parities
  always_comb begin
    for (int logical = 0; logical < LOGICALS; logical++) begin
      mag_t [MIN_TREE-1:0] padded;
      padded = '1;
      for (int group = 0; group < GROUPS; group++) begin
        padded[group] = group_min_s2_q[logical][group];
      end
      column_min_s2[logical] = min_of(padded);
      column_parity_s2[logical] = ^group_parity_s2_q[logical];
    end
  end

  // accumulate over the pass, block-columns outside the column mask add nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logical_min_s3_q <= '1;
      logical_parity_s3_q <= '0;
      conf_s3_done_q <= 1'b0;
    end else begin
      if (core_conf_start_i.valid) begin
        logical_min_s3_q <= '1;
        logical_parity_s3_q <= '0;
      end else if (conf_s2_valid_q && conf_s2_used_q) begin
        for (int logical = 0; logical < LOGICALS; logical++) begin
          if (column_min_s2[logical] < logical_min_s3_q[logical]) begin
            logical_min_s3_q[logical] <= column_min_s2[logical];
          end
        end
        logical_parity_s3_q <= logical_parity_s3_q ^ column_parity_s2;
      end
      conf_s3_done_q <= core_conf_start_i.valid ? ((core_conf_start_i.nb == '0) && !core_conf_start_i.dem)
                                                : (conf_s2_valid_q && conf_s2_last_q);
    end
  end

  // weakest loaded logical
  always_comb begin
    loaded_min_s3 = '1;
    for (int logical = 0; logical < LOGICALS; logical++) begin
      logical_loaded[logical] = (LOGICAL_CNT_W'(logical) < pass_logicals_q);
      if (logical_loaded[logical]) begin
        loaded_min_s3[logical] = logical_min_s3_q[logical];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q.valid <= conf_s3_done_q && !core_conf_start_i.valid;
      if (conf_s3_done_q) begin
        result_q.confidence <= min_of(loaded_min_s3);
        result_q.correction <= logical_parity_s3_q & logical_loaded;
      end
    end
  end

  assign conf_core_result_o = result_q;

endmodule
