module imb_osd
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // pass control and the job
    input osd_start_t                    core_osd_start_i,
    input logic                          core_osd_abort_i,
    input row_slots_t       [MB_MAX-1:0] core_osd_rows_i,
    input window_syndrome_t              core_osd_residual_i,

    // confidence pass tap
    input logic                   core_osd_tap_clear_i,
    input logic                   core_osd_tap_valid_i,
    input logic       [COL_W-1:0] core_osd_tap_col_i,
    input post_word_t             core_osd_tap_word_i,
    input lane_mask_t             core_osd_lane_valid_i,

    // detector-error-model columns
    input lane_mask_t       core_osd_dem_active_i,
    input bank_view_array_t store_osd_view_i,

    // second walk
    output logic       [        COL_W-1:0] osd_post_col_o,
    input  post_word_t                     post_osd_word_i,
    output table_req_t                     osd_store_support_req_o,
    input  logic       [SUPPORT_ROW_W-1:0] store_osd_support_rdata_i,

    // result
    output osd_result_t      osd_core_result_o,
    output window_syndrome_t osd_core_patch_o,
    output osd_event_t       osd_core_event_o
);

  // phase lengths, with a drain that pads the pass to OSD_FIXED_CYCLES + NB + K + 2Q, NB counting the
  // DEM word as a block-column
  localparam int unsigned SELECT_CYCLES = 7;
  localparam int unsigned SWEEP_CYCLES = 3;
  localparam int unsigned DRAIN_CYCLES = OSD_FIXED_CYCLES - 2 - SELECT_CYCLES - SWEEP_CYCLES;
  localparam int unsigned PHASE_W = OSD_K_W;
  localparam int unsigned GROUP_SHIFT = $clog2(OSD_GROUP);
  localparam int unsigned GROUP_INDEX_W = OSD_K_W - GROUP_SHIFT;

  typedef enum logic [2:0] {
    OSD_IDLE,
    OSD_SELECT,
    OSD_LOAD,
    OSD_ELIM,
    OSD_SOLVE,
    OSD_SWEEP,
    OSD_PATCH,
    OSD_DRAIN
  } osd_state_e;

  osd_state_e                           state_q;
  osd_state_e                           state_d;
  logic             [      PHASE_W-1:0] phase_left_q;
  logic             [      PHASE_W-1:0] phase_left_d;
  logic             [GROUP_INDEX_W-1:0] group_q;
  logic                                 phase_last;

  // job fields
  logic             [      OSD_K_W-1:0] k_q;
  logic             [  GROUP_INDEX_W:0] groups_q;
  logic             [  OSD_ORDER_W-1:0] order_q;
  logic             [   OSD_GROUPS-1:0] first_q;
  logic             [   OSD_GROUPS-1:0] start_first;
  logic             [  GROUP_INDEX_W:0] start_groups;

  // stage controls
  logic             [   OSD_GROUPS-1:0] group_select;
  logic             [   OSD_GROUPS-1:0] osd_build_load;
  logic             [   OSD_GROUPS-1:0] osd_build_fetch;
  logic             [   OSD_GROUPS-1:0] osd_build_patch;
  logic                                 osd_elim_step;
  logic                                 osd_elim_finish;
  logic                                 result_load;

  // between the stages
  osd_group_t                           select_build_group;
  logic             [   OSD_GROUPS-1:0] build_elim_load;
  osd_column_t      [    OSD_GROUP-1:0] build_elim_column;
  osd_record_t      [        K_MAX-1:0] build_sweep_record;
  osd_elim_result_t                     elim_sweep_result;
  logic             [        K_MAX-1:0] sweep_build_winner;
  logic                                 sweep_osd_solved;
  logic             [   OSD_COST_W-1:0] sweep_osd_cost;
  logic             [ CORRECTION_W-1:0] sweep_osd_correction;

  osd_result_t                          result_q;
  osd_event_t                           event_q;

  // sequencer
  assign start_groups = (GROUP_INDEX_W + 1)'(((OSD_K_W + 1)'(core_osd_start_i.k) + (OSD_K_W + 1)'(OSD_GROUP - 1))
      >> GROUP_SHIFT);

  // the elimination finds list position 0 in group OSD_GROUPS - Q after the loads
  always_comb begin
    for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
      start_first[group] = ((GROUP_INDEX_W + 1)'(OSD_GROUPS - group) == start_groups);
    end
  end

  assign phase_last = (phase_left_q == PHASE_W'(1));

  always_comb begin
    state_d = state_q;
    phase_left_d = phase_left_q - 1'b1;
    if (phase_last) begin
      unique case (state_q)
        OSD_SELECT: begin
          state_d = OSD_LOAD;
          phase_left_d = PHASE_W'(groups_q);
        end
        OSD_LOAD: begin
          state_d = OSD_ELIM;
          phase_left_d = k_q;
        end
        OSD_ELIM: begin
          state_d = OSD_SOLVE;
          phase_left_d = PHASE_W'(1);
        end
        OSD_SOLVE: begin
          state_d = OSD_SWEEP;
          phase_left_d = PHASE_W'(SWEEP_CYCLES);
        end
        OSD_SWEEP: begin
          state_d = OSD_PATCH;
          phase_left_d = PHASE_W'(groups_q);
        end
        OSD_PATCH: begin
          state_d = OSD_DRAIN;
          phase_left_d = PHASE_W'(DRAIN_CYCLES);
        end
        default: begin
          state_d = OSD_IDLE;
          phase_left_d = '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OSD_IDLE;
      phase_left_q <= '0;
      group_q <= '0;
      k_q <= '0;
      groups_q <= '0;
      order_q <= '0;
      first_q <= '0;
    end else if (core_osd_start_i.valid) begin
      state_q <= OSD_SELECT;
      phase_left_q <= PHASE_W'(core_osd_start_i.nb) + PHASE_W'(core_osd_start_i.dem) + PHASE_W'(SELECT_CYCLES);
      group_q <= '0;
      k_q <= core_osd_start_i.k;
      groups_q <= start_groups;
      order_q <= core_osd_start_i.order;
      first_q <= start_first;
    end else if (core_osd_abort_i) begin
      state_q <= OSD_IDLE;
      phase_left_q <= '0;
      group_q <= '0;
    end else if (state_q != OSD_IDLE) begin
      state_q <= state_d;
      phase_left_q <= phase_left_d;
      group_q <= (phase_last || !((state_q == OSD_LOAD) || (state_q == OSD_PATCH))) ? '0 : group_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
      group_select[group] = (group_q == GROUP_INDEX_W'(group));
    end
  end

  assign osd_build_load = (state_q == OSD_LOAD) ? group_select : '0;
  assign osd_build_patch = (state_q == OSD_PATCH) ? group_select : '0;
  assign osd_elim_step = (state_q == OSD_ELIM);
  assign osd_elim_finish = (state_q == OSD_SOLVE);
  assign result_load = (state_q == OSD_DRAIN) && phase_last && !core_osd_start_i.valid && !core_osd_abort_i;

  // the builder fetches each patch group one cycle ahead, group 0 in the last sweep cycle
  always_comb begin
    osd_build_fetch = '0;
    if ((state_q == OSD_SWEEP) && phase_last) begin
      osd_build_fetch = OSD_GROUPS'(1);
    end else if ((state_q == OSD_PATCH) && !phase_last) begin
      for (int unsigned group = 1; group < OSD_GROUPS; group++) begin
        osd_build_fetch[group] = group_select[group-1];
      end
    end
  end

  // stages
  imb_osd_select u_select (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_osd_tap_clear_i        (core_osd_tap_clear_i),
      .core_osd_tap_valid_i        (core_osd_tap_valid_i),
      .core_osd_tap_col_i          (core_osd_tap_col_i),
      .core_osd_tap_word_i         (core_osd_tap_word_i),
      .core_osd_lane_valid_i       (core_osd_lane_valid_i),
      .core_osd_dem_active_i       (core_osd_dem_active_i),
      .osd_select_start_i          (core_osd_start_i),
      .osd_select_abort_i          (core_osd_abort_i),
      .select_post_col_o           (osd_post_col_o),
      .post_select_word_i          (post_osd_word_i),
      .select_store_support_req_o  (osd_store_support_req_o),
      .store_select_support_rdata_i(store_osd_support_rdata_i),
      .select_build_group_o        (select_build_group)
  );

  imb_osd_build u_build (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .osd_build_start_i    (core_osd_start_i.valid),
      .core_build_bank_i    (core_osd_start_i.bank),
      .core_build_mb_i      (core_osd_start_i.mb),
      .core_build_z_i       (core_osd_start_i.z),
      .core_build_col_mask_i(core_osd_start_i.col_mask),
      .core_build_dem_mask_i(core_osd_start_i.dem_mask),
      .core_build_rows_i    (core_osd_rows_i),
      .store_build_view_i   (store_osd_view_i),
      .select_build_group_i (select_build_group),
      .osd_build_load_i     (osd_build_load),
      .osd_build_fetch_i    (osd_build_fetch),
      .osd_build_patch_i    (osd_build_patch),
      .build_elim_load_o    (build_elim_load),
      .build_elim_column_o  (build_elim_column),
      .build_sweep_record_o (build_sweep_record),
      .sweep_build_winner_i (sweep_build_winner),
      .build_osd_patch_o    (osd_core_patch_o)
  );

  imb_osd_elim u_elim (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .osd_elim_start_i    (core_osd_start_i.valid),
      .osd_elim_abort_i    (core_osd_abort_i),
      .osd_elim_first_i    (first_q),
      .core_elim_residual_i(core_osd_residual_i),
      .build_elim_load_i   (build_elim_load),
      .build_elim_column_i (build_elim_column),
      .osd_elim_step_i     (osd_elim_step),
      .osd_elim_finish_i   (osd_elim_finish),
      .osd_elim_order_i    (order_q),
      .elim_sweep_result_o (elim_sweep_result)
  );

  imb_osd_sweep u_sweep (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .osd_sweep_start_i     (core_osd_start_i.valid),
      .osd_sweep_abort_i     (core_osd_abort_i),
      .elim_sweep_result_i   (elim_sweep_result),
      .build_sweep_record_i  (build_sweep_record),
      .sweep_build_winner_o  (sweep_build_winner),
      .sweep_osd_solved_o    (sweep_osd_solved),
      .sweep_osd_cost_o      (sweep_osd_cost),
      .sweep_osd_correction_o(sweep_osd_correction)
  );

  // result and counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      event_q  <= '0;
    end else begin
      result_q.valid <= result_load;
      event_q.run <= result_load;
      event_q.solved <= result_load && sweep_osd_solved;
      if (result_load) begin
        result_q.solved <= sweep_osd_solved;
        result_q.cost <= sweep_osd_cost;
        result_q.correction <= sweep_osd_correction;
      end
    end
  end

  assign osd_core_result_o = result_q;
  assign osd_core_event_o  = event_q;

endmodule
