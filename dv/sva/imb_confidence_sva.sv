module imb_confidence_sva
  import imb_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input conf_start_t                      core_conf_start_i,
    input conf_result_t                     conf_core_result_o,
    input logic         [        COL_W-1:0] conf_core_post_col_o,
    input post_word_t                       core_conf_post_word_i,
    input logic                             conf_osd_tap_valid_o,
    input table_req_t                       conf_store_support_req_o,
    input logic         [SUPPORT_ROW_W-1:0] store_conf_support_rdata_i,
    input logic         [         NB_W-1:0] walk_nb_q,
    input logic                             walk_dem_q,
    input logic                             walk_bank_q,
    input logic         [LOGICAL_CNT_W-1:0] pass_logicals_q
);

  // a result is due nb plus this many cycles after the start
  localparam int unsigned PASS_LATENCY = 3;
  localparam int unsigned AGE_W = NB_W + 3;

  logic                     pass_open_q;
  logic [        AGE_W-1:0] pass_age_q;
  logic [        AGE_W-1:0] pass_due_q;
  logic [LOGICAL_CNT_W-1:0] pass_logicals_seen_q;
  logic [         NB_W-1:0] issue_nb;
  logic                     issue_dem;
  logic                     issue_bank;
  logic                     request_dem;
  logic [        COL_W-1:0] previous_col_q;

  assign issue_nb = core_conf_start_i.valid ? core_conf_start_i.nb : walk_nb_q;
  assign issue_dem = core_conf_start_i.valid ? core_conf_start_i.dem : walk_dem_q;
  assign issue_bank = core_conf_start_i.valid ? core_conf_start_i.bank : walk_bank_q;
  assign request_dem = conf_store_support_req_o.valid && (conf_store_support_req_o.col == COL_W'(DEM_COL));

  always_ff @(posedge clk_i) begin
    previous_col_q <= conf_store_support_req_o.col;
  end

  // pass reference timing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= 1'b0;
      pass_age_q <= '0;
      pass_due_q <= '0;
      pass_logicals_seen_q <= '0;
    end else begin
      if (core_conf_start_i.valid) begin
        pass_open_q <= 1'b1;
        pass_age_q <= AGE_W'(1);
        pass_due_q <= ((core_conf_start_i.nb == '0) && !core_conf_start_i.dem)
            ? AGE_W'(2)
            : AGE_W'(core_conf_start_i.nb) + AGE_W'(core_conf_start_i.dem) + AGE_W'(PASS_LATENCY);
        pass_logicals_seen_q <= core_conf_start_i.logicals;
      end else if (pass_open_q) begin
        pass_open_q <= !conf_core_result_o.valid;
        pass_age_q  <= pass_age_q + 1'b1;
      end
    end
  end

  // start protocol
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_conf_start_i.valid |-> !pass_open_q || conf_core_result_o.valid);

  a_start_geometry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_conf_start_i.valid |-> (core_conf_start_i.nb >= NB_W'(1))
                                && (core_conf_start_i.nb <= NB_W'(NB_MAX))
                                && (core_conf_start_i.z <= Z_W'(Z_MAX))
                                && (core_conf_start_i.logicals <= LOGICAL_CNT_W'(LOGICALS)));

  // column walk
  a_request_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_store_support_req_o.valid |-> pass_open_q || core_conf_start_i.valid);

  a_request_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_store_support_req_o.valid
    |-> (conf_store_support_req_o.col == conf_core_post_col_o)
        && ((NB_W'(conf_store_support_req_o.col) < issue_nb) || (request_dem && issue_dem))
        && (conf_store_support_req_o.bank == issue_bank));

  a_walk_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_conf_start_i.valid && (core_conf_start_i.nb != '0)
    |-> conf_store_support_req_o.valid && (conf_store_support_req_o.col == '0));

  a_walk_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_store_support_req_o.valid && (NB_W'(conf_store_support_req_o.col) + 1'b1 < issue_nb)
    |=> core_conf_start_i.valid || (conf_store_support_req_o.valid
        && (conf_store_support_req_o.col == previous_col_q + 1'b1)));

  a_walk_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_store_support_req_o.valid && (NB_W'(conf_store_support_req_o.col) + 1'b1 == issue_nb) && !issue_dem
    |=> core_conf_start_i.valid || !conf_store_support_req_o.valid);

  // the DEM word follows the last block-column and ends the walk
  a_walk_dem_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_store_support_req_o.valid && (NB_W'(conf_store_support_req_o.col) + 1'b1 == issue_nb) && issue_dem
    |=> core_conf_start_i.valid || request_dem);

  a_walk_dem_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_dem |=> core_conf_start_i.valid || !conf_store_support_req_o.valid);

  // the tap marks exactly the posterior reads of the walk
  a_tap_is_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conf_osd_tap_valid_o == conf_store_support_req_o.valid);

  // result
  a_result_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid == (pass_open_q && (pass_age_q == pass_due_q)));

  a_result_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid |=> !conf_core_result_o.valid);

  a_result_unloaded_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid
    |-> ((conf_core_result_o.correction >> pass_logicals_seen_q) == '0));

  a_result_no_logicals :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid && (pass_logicals_seen_q == '0)
    |-> (conf_core_result_o.confidence == CONF_W'(CONF_FULL)));

  a_logicals_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_open_q |-> (pass_logicals_q == pass_logicals_seen_q));

  c_pass_full_width :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid && (walk_nb_q == NB_W'(NB_MAX)));

  c_pass_confidence_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid && (conf_core_result_o.confidence == '0));

  // reference pass, with the column mask of the start
  logic       [      NB_MAX-1:0]             ref_mask_q;
  lane_mask_t                                ref_dem_mask_q;
  lane_mask_t                                ref_lanes_q;
  logic       [         Z_W-1:0]             ref_z_q;
  logic                                      ref_data_q;
  logic                                      ref_used_q;
  post_word_t                                ref_word_q;
  logic       [    LOGICALS-1:0][CONF_W-1:0] ref_min_q;
  logic       [    LOGICALS-1:0]             ref_parity_q;
  logic       [      NB_MAX-1:0]             issue_mask;
  logic       [      NB_MAX-1:0]             pass_columns;
  logic       [      CONF_W-1:0]             ref_confidence;
  logic       [CORRECTION_W-1:0]             ref_correction;

  assign issue_mask = core_conf_start_i.valid ? core_conf_start_i.col_mask : ref_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_mask_q <= '0;
      ref_dem_mask_q <= '0;
      ref_lanes_q <= '0;
      ref_z_q <= '0;
      ref_data_q <= 1'b0;
      ref_used_q <= 1'b0;
      ref_word_q <= '0;
    end else begin
      if (core_conf_start_i.valid) begin
        ref_mask_q <= core_conf_start_i.col_mask;
        ref_dem_mask_q <= core_conf_start_i.dem_mask;
        ref_z_q <= core_conf_start_i.z;
      end
      ref_data_q <= conf_store_support_req_o.valid;
      ref_used_q <= request_dem || ((conf_store_support_req_o.col < COL_W'(NB_MAX))
                                    && issue_mask[conf_store_support_req_o.col]);
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (request_dem) begin
          ref_lanes_q[lane] <= core_conf_start_i.valid ? core_conf_start_i.dem_mask[lane] : ref_dem_mask_q[lane];
        end else begin
          ref_lanes_q[lane] <= (lane < int'(core_conf_start_i.valid ? core_conf_start_i.z : ref_z_q));
        end
      end
      ref_word_q <= core_conf_post_word_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_min_q <= '1;
      ref_parity_q <= '0;
    end else if (core_conf_start_i.valid) begin
      ref_min_q <= '1;
      ref_parity_q <= '0;
    end else if (ref_data_q && ref_used_q) begin
      for (int logical = 0; logical < LOGICALS; logical++) begin
        logic [CONF_W-1:0] least;
        logic              parity;
        least  = ref_min_q[logical];
        parity = ref_parity_q[logical];
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if (ref_lanes_q[lane] && store_conf_support_rdata_i[logical*Z_MAX+lane]) begin
            logic [CONF_W-1:0] magnitude;
            magnitude = ref_word_q[lane][POST_W-1] ? CONF_W'(-ref_word_q[lane]) : CONF_W'(ref_word_q[lane]);
            if (magnitude < least) begin
              least = magnitude;
            end
            parity = parity ^ ref_word_q[lane][POST_W-1];
          end
        end
        ref_min_q[logical] <= least;
        ref_parity_q[logical] <= parity;
      end
    end
  end

  always_comb begin
    ref_confidence = CONF_W'(CONF_FULL);
    ref_correction = '0;
    for (int logical = 0; logical < LOGICALS; logical++) begin
      if (logical < int'(pass_logicals_seen_q)) begin
        ref_correction[logical] = ref_parity_q[logical];
        if (ref_min_q[logical] < ref_confidence) begin
          ref_confidence = ref_min_q[logical];
        end
      end
    end
    for (int col = 0; col < NB_MAX; col++) begin
      pass_columns[col] = (col < int'(walk_nb_q));
    end
  end

  a_result_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid |-> (conf_core_result_o.confidence == ref_confidence)
                                 && (conf_core_result_o.correction == ref_correction));

  c_pass_dem :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid && walk_dem_q && (ref_dem_mask_q != '0));

  c_pass_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    conf_core_result_o.valid && ((pass_columns & ~ref_mask_q) != '0));

endmodule
