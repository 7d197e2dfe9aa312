module imb_osd_select_sva
  import imb_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             core_osd_tap_clear_i,
    input logic                             core_osd_tap_valid_i,
    input logic           [      COL_W-1:0] core_osd_tap_col_i,
    input lane_mask_t                       core_osd_dem_active_i,
    input osd_start_t                       osd_select_start_i,
    input logic                             osd_select_abort_i,
    input logic           [      COL_W-1:0] select_post_col_o,
    input table_req_t                       select_store_support_req_o,
    input osd_group_t                       select_build_group_o,
    input logic           [OSD_COUNT_W-1:0] record_count_q,
    input logic                             walk_s1_valid_q,
    input lane_mask_t                       tie_s1,
    input lane_mask_t                       select_s1,
    input osd_threshold_t                   threshold
);

  localparam int unsigned AGE_W = NB_W + 4;
  localparam int unsigned GROUP_AGE = 7;
  localparam int unsigned COUNT_W = NB_W + Z_W;

  typedef struct packed {
    logic [OSD_KEY_W-1:0] key;
    logic [COUNT_W-1:0]   index;
  } order_t;

  logic                       tap_open_q;
  logic       [          2:0] tap_history_q;
  logic                       walk_fresh_q;
  logic       [    COL_W-1:0] tap_col_q;
  logic                       pass_open_q;
  logic       [    AGE_W-1:0] pass_age_q;
  osd_start_t                 pass_q;
  logic       [  OSD_K_W-1:0] pass_listed_q;
  logic       [    AGE_W-1:0] group_first;
  logic       [    AGE_W-1:0] group_total;
  logic                       group_due;
  logic       [    AGE_W-1:0] group_index;
  logic                       order_seen_q;
  order_t                     order_last_q;
  order_t     [OSD_GROUP-1:0] order_cand;
  logic       [OSD_GROUP-1:0] cand_expected;
  logic       [  COUNT_W-1:0] frame_columns;
  lane_mask_t                 pass_dem_active_q;
  logic       [    AGE_W-1:0] pass_cols;
  logic       [      Z_W-1:0] dem_columns;
  logic       [OSD_GROUP-1:0] cand_dem;

  // tap walk of the confidence pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_open_q <= 1'b0;
      tap_col_q  <= '0;
    end else if (core_osd_tap_valid_i) begin
      tap_open_q <= 1'b1;
      tap_col_q  <= core_osd_tap_col_i;
    end
  end

  a_tap_starts_with_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_tap_clear_i |-> core_osd_tap_valid_i && (core_osd_tap_col_i == '0));

  a_tap_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_tap_valid_i && !core_osd_tap_clear_i
    |-> tap_open_q && ((core_osd_tap_col_i == tap_col_q + 1'b1)
                       || ((core_osd_tap_col_i == COL_W'(DEM_COL)) && (tap_col_q != COL_W'(DEM_COL)))));

  // the key store takes the last tapped word three cycles after its tap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_history_q <= '0;
    end else begin
      tap_history_q <= {tap_history_q[1:0], core_osd_tap_valid_i};
    end
  end

  a_start_after_tap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_select_start_i.valid |-> !core_osd_tap_valid_i && (tap_history_q[1:0] == '0));

  // a pass overwrites the key store, so every start needs a first walk of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_fresh_q <= 1'b0;
    end else if (core_osd_tap_clear_i) begin
      walk_fresh_q <= 1'b1;
    end else if (osd_select_start_i.valid) begin
      walk_fresh_q <= 1'b0;
    end
  end

  a_start_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_select_start_i.valid |-> walk_fresh_q);

  // start of a pass
  a_tap_outside_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_osd_tap_valid_i |-> !pass_open_q);

  a_start_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_select_start_i.valid |-> (osd_select_start_i.nb >= NB_W'(1))
                                 && (osd_select_start_i.nb <= NB_W'(NB_MAX))
                                 && (osd_select_start_i.z >= Z_W'(1))
                                 && (osd_select_start_i.z <= Z_W'(Z_MAX))
                                 && (osd_select_start_i.k >= OSD_K_W'(1))
                                 && (osd_select_start_i.k <= OSD_K_W'(K_MAX)));

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_select_start_i.valid |-> !pass_open_q || osd_select_abort_i);

  // pass reference timing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= 1'b0;
      pass_age_q <= '0;
      pass_q <= '0;
      pass_dem_active_q <= '0;
      pass_listed_q <= '0;
    end else if (osd_select_start_i.valid) begin
      pass_open_q <= 1'b1;
      pass_age_q <= AGE_W'(1);
      pass_q <= osd_select_start_i;
      pass_dem_active_q <= osd_select_start_i.dem ? core_osd_dem_active_i : '0;
      pass_listed_q <= '0;
    end else if (osd_select_abort_i) begin
      pass_open_q <= 1'b0;
    end else if (pass_open_q) begin
      pass_open_q <= (pass_age_q < group_first + group_total);
      pass_age_q  <= pass_age_q + 1'b1;
      if (select_build_group_o.valid) begin
        pass_listed_q <= pass_listed_q + OSD_K_W'($countones(select_build_group_o.cand_valid));
      end
    end
  end

  always_comb begin
    dem_columns = Z_W'($countones(pass_dem_active_q));
    pass_cols = AGE_W'(pass_q.nb) + AGE_W'(pass_q.dem);
    frame_columns = COUNT_W'(pass_q.nb) * COUNT_W'(pass_q.z) + COUNT_W'(dem_columns);
    group_first = pass_cols + AGE_W'(GROUP_AGE);
    group_total = AGE_W'(OSD_K_W'(pass_q.k + OSD_K_W'(OSD_GROUP - 1)) >> $clog2(OSD_GROUP));
    group_due = pass_open_q && (pass_age_q >= group_first) && (pass_age_q < group_first + group_total);
    group_index = pass_age_q - group_first;
    for (int position = 0; position < OSD_GROUP; position++) begin
      logic [COUNT_W-1:0] place;
      place = COUNT_W'(group_index) * COUNT_W'(OSD_GROUP) + COUNT_W'(position);
      cand_expected[position] = (place < COUNT_W'(pass_q.k)) && (place < frame_columns);
      cand_dem[position] = (select_build_group_o.cand[position].col == COL_W'(DEM_COL));
      order_cand[position].key = select_build_group_o.cand[position].key;
      if (cand_dem[position]) begin
        order_cand[position].index = COUNT_W'(pass_q.nb) * COUNT_W'(pass_q.z)
                                     + COUNT_W'(select_build_group_o.cand[position].lane);
      end else begin
        order_cand[position].index = COUNT_W'(select_build_group_o.cand[position].col) * COUNT_W'(pass_q.z)
                                     + COUNT_W'(select_build_group_o.cand[position].lane);
      end
    end
  end

  // second walk, with posterior words in cycles 2 to nb + 1, the DEM word after them, and support
  // rows one cycle later
  a_walk_posteriors :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_open_q && !osd_select_start_i.valid && (pass_age_q >= AGE_W'(2))
    && (pass_age_q <= AGE_W'(pass_q.nb) + 1'b1)
    |-> (select_post_col_o == COL_W'(pass_age_q - AGE_W'(2))));

  a_walk_dem_posterior :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_open_q && !osd_select_start_i.valid && pass_q.dem && (pass_age_q == AGE_W'(pass_q.nb) + AGE_W'(2))
    |-> (select_post_col_o == COL_W'(DEM_COL)));

  a_walk_support :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_store_support_req_o.valid
    == (pass_open_q && !osd_select_start_i.valid && (pass_age_q >= AGE_W'(3))
        && (pass_age_q <= pass_cols + AGE_W'(2))));

  a_walk_support_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_store_support_req_o.valid
    |-> (select_store_support_req_o.col == ((pass_age_q == AGE_W'(pass_q.nb) + AGE_W'(3)) ? COL_W'(DEM_COL)
                                                                                     : COL_W'(pass_age_q - AGE_W'(3))))
        && (select_store_support_req_o.bank == pass_q.bank));

  // candidate groups
  a_group_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_build_group_o.valid == (group_due && !osd_select_start_i.valid));

  a_group_idle_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !select_build_group_o.valid |-> (select_build_group_o == '0));

  a_group_candidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_build_group_o.valid |-> (select_build_group_o.cand_valid == cand_expected));

  // list order and candidate fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q <= 1'b0;
      order_last_q <= '0;
    end else if (osd_select_start_i.valid) begin
      order_seen_q <= 1'b0;
    end else if (select_build_group_o.valid) begin
      for (int position = 0; position < OSD_GROUP; position++) begin
        if (select_build_group_o.cand_valid[position]) begin
          order_seen_q <= 1'b1;
          order_last_q <= order_cand[position];
        end
      end
    end
  end

  for (genvar position = 0; position < OSD_GROUP; position++) begin : g_position
    a_cand_in_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_build_group_o.valid && select_build_group_o.cand_valid[position]
      |-> cand_dem[position] ? pass_dem_active_q[select_build_group_o.cand[position].lane]
                             : (NB_W'(select_build_group_o.cand[position].col) < pass_q.nb)
                               && (Z_W'(select_build_group_o.cand[position].lane) < pass_q.z));

    a_cand_logical_masked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_build_group_o.valid && select_build_group_o.cand_valid[position]
      && (cand_dem[position] ? !pass_q.dem_mask[select_build_group_o.cand[position].lane]
                             : !pass_q.col_mask[select_build_group_o.cand[position].col])
      |-> (select_build_group_o.cand[position].logical == '0));

    a_cand_unused_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_build_group_o.valid && !select_build_group_o.cand_valid[position]
      |-> (select_build_group_o.cand[position] == '0));

    if (position > 0) begin : g_after
      a_cand_ascending :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_build_group_o.valid && select_build_group_o.cand_valid[position]
        |-> (order_cand[position-1] < order_cand[position]));
    end else begin : g_first
      a_cand_after_last_group :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        select_build_group_o.valid && select_build_group_o.cand_valid[0] && order_seen_q
        |-> (order_last_q < order_cand[0]));
    end
  end

  a_list_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_open_q && !osd_select_start_i.valid && !osd_select_abort_i
    && (pass_age_q == group_first + group_total)
    |-> (COUNT_W'(pass_listed_q) == ((COUNT_W'(pass_q.k) < frame_columns) ? COUNT_W'(pass_q.k)
                                                                          : frame_columns)));

  // after a tap the record buffer holds the key store, whose keys lie below the K_MAX-th key
  a_store_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tap_history_q != '0) |-> record_count_q < OSD_COUNT_W'(K_MAX));

  a_records_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_count_q <= OSD_COUNT_W'(K_MAX));

  // coverage
  c_store_nearly_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tap_history_q[2] && (record_count_q == OSD_COUNT_W'(K_MAX - 1)));

  c_ties_at_boundary :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    select_build_group_o.valid && select_build_group_o.cand_valid[0]
    && order_seen_q && (order_last_q.key == order_cand[0].key));

  // the threshold key admitted in part, across words and within one word
  c_tie_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    walk_s1_valid_q && ((tie_s1 & ~select_s1) != '0));

  c_tie_split_in_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    walk_s1_valid_q && ((tie_s1 & select_s1) != '0) && ((tie_s1 & ~select_s1) != '0));

  c_dem_candidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    select_build_group_o.valid && ((select_build_group_o.cand_valid & cand_dem) != '0));

  c_list_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    group_due && (frame_columns < COUNT_W'(pass_q.k)));

  c_abort_in_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    osd_select_abort_i && select_store_support_req_o.valid);

  // a threshold that is a key value admits at least one column of that key
  a_threshold_ties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      osd_select_start_i.valid, 2
  ) && !threshold.key[OSD_KEY_W] |-> threshold.ties != '0);

endmodule
