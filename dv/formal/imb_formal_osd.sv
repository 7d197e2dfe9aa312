module imb_formal_osd
  import imb_pkg::*;
#(
    // 0 pass time, 1 solved result reproduces the residual
    parameter int unsigned PROPERTY = 0,
    // 1 lets a start carry the DEM word, with free active lanes and column views
    parameter bit DEM = 1'b0
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input osd_start_t                           core_osd_start_i,
    input logic                                 core_osd_abort_i,
    input row_slots_t       [       MB_MAX-1:0] core_osd_rows_i,
    input window_syndrome_t                     core_osd_residual_i,
    input logic                                 core_osd_tap_clear_i,
    input logic                                 core_osd_tap_valid_i,
    input logic             [        COL_W-1:0] core_osd_tap_col_i,
    input post_word_t                           core_osd_tap_word_i,
    input lane_mask_t                           core_osd_lane_valid_i,
    input post_word_t                           post_osd_word_i,
    input logic             [SUPPORT_ROW_W-1:0] store_osd_support_rdata_i,
    input post_word_t       [       NB_MAX-1:0] free_post_i,
    input osd_start_t                           free_job_i,
    input lane_mask_t                           free_dem_active_i,
    input bank_view_array_t                     free_view_i
);

  localparam int unsigned PROPERTY_TIME = 0;
  localparam int unsigned PROPERTY_SOLVED = 1;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned GROUP_W = $clog2(OSD_GROUPS + 1);
  localparam int unsigned TAP_GAP = 2;

  function automatic logic [AGE_W-1:0] osd_bound(logic [NB_W-1:0] nb, logic [OSD_K_W-1:0] k);
    return AGE_W'(OSD_FIXED_CYCLES + int'(nb) + int'(k)
                  + 2 * ((int'(k) + OSD_GROUP - 1) / OSD_GROUP));
  endfunction

  function automatic logic start_legal(osd_start_t start);
    return (start.k >= OSD_K_W'(1)) && (start.k <= OSD_K_W'(K_MAX))
           && (start.order <= OSD_ORDER_W'(OSD_ORDER_MAX))
           && (start.mb >= MB_W'(1)) && (start.mb <= MB_W'(MB_MAX))
           && (start.nb >= NB_W'(1)) && (start.nb <= NB_W'(NB_MAX))
           && (start.z >= Z_W'(2)) && (start.z <= Z_W'(Z_MAX));
  endfunction

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // DEM inputs, held while a pass runs
  lane_mask_t       core_osd_dem_active;
  bank_view_array_t store_osd_view;

  assign core_osd_dem_active = DEM ? free_dem_active_i : '0;
  assign store_osd_view = DEM ? free_view_i : '0;

  // unit under proof
  logic             [        COL_W-1:0] osd_post_col;
  table_req_t                           osd_store_support_req;
  osd_result_t                          osd_core_result;
  window_syndrome_t                     osd_core_patch;
  osd_event_t                           osd_core_event;

  imb_osd u_osd (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_osd_start_i         (core_osd_start_i),
      .core_osd_abort_i         (core_osd_abort_i),
      .core_osd_rows_i          (core_osd_rows_i),
      .core_osd_residual_i      (core_osd_residual_i),
      .core_osd_tap_clear_i     (core_osd_tap_clear_i),
      .core_osd_tap_valid_i     (core_osd_tap_valid_i),
      .core_osd_tap_col_i       (core_osd_tap_col_i),
      .core_osd_tap_word_i      (core_osd_tap_word_i),
      .core_osd_lane_valid_i    (core_osd_lane_valid_i),
      .core_osd_dem_active_i    (core_osd_dem_active),
      .store_osd_view_i         (store_osd_view),
      .osd_post_col_o           (osd_post_col),
      .post_osd_word_i          (post_osd_word_i),
      .osd_store_support_req_o  (osd_store_support_req),
      .store_osd_support_rdata_i(store_osd_support_rdata_i),
      .osd_core_result_o        (osd_core_result),
      .osd_core_patch_o         (osd_core_patch),
      .osd_core_event_o         (osd_core_event)
  );

  // pass in flight and its age
  logic             pending_q;
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      age_q <= '0;
      bound_q <= '0;
    end else if (core_osd_start_i.valid) begin
      pending_q <= 1'b1;
      age_q <= AGE_W'(1);
      bound_q <= osd_bound(core_osd_start_i.nb + NB_W'(core_osd_start_i.dem), core_osd_start_i.k);
    end else if (core_osd_abort_i || osd_core_result.valid) begin
      pending_q <= 1'b0;
      age_q <= '0;
    end else if (pending_q && (age_q != '1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  lane_mask_t       dem_active_last_q;
  bank_view_array_t view_last_q;

  always_ff @(posedge clk_i) begin
    dem_active_last_q <= core_osd_dem_active;
    view_last_q <= store_osd_view;
  end

  always_comb begin
    if (pending_q) begin
      assume (core_osd_dem_active == dem_active_last_q);
      assume (store_osd_view == view_last_q);
    end
  end

  // the core starts a pass only from its finish state and aborts only in its OSD state
  always_comb begin
    if (core_osd_start_i.valid) begin
      assume (start_legal(core_osd_start_i));
      assume (DEM || !core_osd_start_i.dem);
      assume (!pending_q);
      assume (!core_osd_abort_i);
    end
    if (pending_q) begin
      assume (!core_osd_tap_clear_i);
      assume (!core_osd_tap_valid_i);
    end
  end

  if (PROPERTY == PROPERTY_TIME) begin : g_time
    // a result exactly O(b) after a start that was not aborted, and no other
    always_comb begin
      if (rst_ni) begin
        assert (osd_core_result.valid == (pending_q && (age_q == bound_q)));
        assert (osd_core_event.run == osd_core_result.valid);
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (osd_core_result.valid
               && (bound_q == osd_bound(NB_W'(NB_MAX + int'(DEM)), OSD_K_W'(K_MAX))));
      end
    end
  end

  if (PROPERTY == PROPERTY_SOLVED) begin : g_solved
    osd_start_t                                 job;
    post_word_t       [NB_MAX-1:0]              post;
    osd_start_t                                 job_last_q;
    post_word_t       [NB_MAX-1:0]              post_last_q;
    row_slots_t       [MB_MAX-1:0]              rows_last_q;
    window_syndrome_t                           residual_last_q;
    lane_mask_t                                 job_lanes;
    logic             [NB_W-1:0]                tap_count_q;
    logic             [   1:0]                  tap_gap_q;
    logic             [GROUP_W-1:0]             group_count_q;
    logic             [ K_MAX-1:0]              cand_valid_q;
    logic             [ K_MAX-1:0][COL_W-1:0]   cand_col_q;
    logic             [ K_MAX-1:0][LANE_W-1:0]  cand_lane_q;
    logic             [ K_MAX-1:0]              winner;
    window_syndrome_t                           winner_syndrome;
    logic                                       syndrome_match;
    osd_group_t                                 group;

    // one job, constant over the trace: geometry, slots, residual and posteriors
    assign job = free_job_i;
    assign post = free_post_i;

    always_ff @(posedge clk_i) begin
      job_last_q <= free_job_i;
      post_last_q <= free_post_i;
      rows_last_q <= core_osd_rows_i;
      residual_last_q <= core_osd_residual_i;
    end

    always_comb begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        job_lanes[lane] = (Z_W'(lane) < job.z);
      end
    end

    always_comb begin
      assume (start_legal(job));
      if (started_q) begin
        assume (free_job_i == job_last_q);
        assume (free_post_i == post_last_q);
        assume (core_osd_rows_i == rows_last_q);
        assume (core_osd_residual_i == residual_last_q);
      end
      assume (core_osd_lane_valid_i == job_lanes);
      if (core_osd_start_i.valid) begin
        assume (core_osd_start_i.mb == job.mb);
        assume (core_osd_start_i.nb == job.nb);
        assume (core_osd_start_i.z == job.z);
        assume (core_osd_start_i.k == job.k);
        assume (core_osd_start_i.order == job.order);
      end
    end

    // slots of the job's block-rows name its columns with shifts below Z, one slot per column
    always_comb begin
      for (int row = 0; row < MB_MAX; row++) begin
        if (MB_W'(row) < job.mb) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (core_osd_rows_i[row][slot].valid) begin
              assume (NB_W'(core_osd_rows_i[row][slot].col) < job.nb);
              assume (Z_W'(core_osd_rows_i[row][slot].shift) < job.z);
              for (int other = 0; other < slot; other++) begin
                assume (!(core_osd_rows_i[row][other].valid
                          && (core_osd_rows_i[row][other].col == core_osd_rows_i[row][slot].col)));
              end
            end
          end
        end
      end
    end

    // residual zero outside the job's checks
    always_comb begin
      for (int row = 0; row < MB_MAX; row++) begin
        if (MB_W'(row) >= job.mb) begin
          assume (core_osd_residual_i[row] == '0);
        end else begin
          assume ((core_osd_residual_i[row] & ~job_lanes) == '0);
        end
      end
    end

    // The confidence pass taps columns 0 to NB - 1 in order after its clear,
    // and the pass starts at least two cycles after the last tap.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tap_count_q <= '0;
        tap_gap_q <= '0;
      end else begin
        if (core_osd_tap_clear_i) begin
          tap_count_q <= '0;
        end else if (core_osd_tap_valid_i) begin
          tap_count_q <= tap_count_q + 1'b1;
        end
        if (core_osd_tap_clear_i || core_osd_tap_valid_i) begin
          tap_gap_q <= '0;
        end else if (tap_gap_q != 2'(TAP_GAP)) begin
          tap_gap_q <= tap_gap_q + 1'b1;
        end
      end
    end

    always_comb begin
      if (core_osd_tap_valid_i) begin
        assume (!core_osd_tap_clear_i);
        assume (tap_count_q < job.nb);
        assume (NB_W'(core_osd_tap_col_i) == tap_count_q);
        assume (core_osd_tap_word_i == post[core_osd_tap_col_i]);
      end
      if (core_osd_start_i.valid) begin
        assume (tap_count_q == job.nb);
        assume (tap_gap_q == 2'(TAP_GAP));
      end
      if (NB_W'(osd_post_col) < job.nb) begin
        assume (post_osd_word_i == post[osd_post_col]);
      end
    end

    // candidates of every list position, as the selection issues them
    assign group = u_osd.select_build_group;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_count_q <= '0;
        cand_valid_q <= '0;
      end else if (core_osd_start_i.valid) begin
        group_count_q <= '0;
        cand_valid_q <= '0;
      end else if (group.valid) begin
        group_count_q <= group_count_q + 1'b1;
        for (int member = 0; member < OSD_GROUP; member++) begin
          for (int position = 0; position < K_MAX; position++) begin
            if (position == int'(group_count_q) * OSD_GROUP + member) begin
              cand_valid_q[position] <= group.cand_valid[member];
              cand_col_q[position] <= group.cand[member].col;
              cand_lane_q[position] <= group.cand[member].lane;
            end
          end
        end
      end
    end

    // H_S x* over the job's checks
    assign winner = u_osd.sweep_build_winner;

    always_comb begin
      winner_syndrome = '0;
      for (int row = 0; row < MB_MAX; row++) begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          for (int position = 0; position < K_MAX; position++) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              logic [Z_W:0] check_lane;
              check_lane = (Z_W + 1)'(cand_lane_q[position]) + (Z_W + 1)'(job.z)
                           - (Z_W + 1)'(core_osd_rows_i[row][slot].shift);
              if (check_lane >= (Z_W + 1)'(job.z)) begin
                check_lane = check_lane - (Z_W + 1)'(job.z);
              end
              if (winner[position] && cand_valid_q[position] && (MB_W'(row) < job.mb)
                  && core_osd_rows_i[row][slot].valid
                  && (core_osd_rows_i[row][slot].col == cand_col_q[position])
                  && (check_lane == (Z_W + 1)'(lane))) begin
                winner_syndrome[row][lane] ^= 1'b1;
              end
            end
          end
        end
      end
    end

    always_comb begin
      syndrome_match = 1'b1;
      for (int row = 0; row < MB_MAX; row++) begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if ((MB_W'(row) < job.mb) && job_lanes[lane]
              && (winner_syndrome[row][lane] != core_osd_residual_i[row][lane])) begin
            syndrome_match = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (!(osd_core_result.valid && osd_core_result.solved && pending_q) || syndrome_match);
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (osd_core_result.valid && osd_core_result.solved && pending_q
               && (winner != '0) && (job.z == Z_W'(Z_MAX)));
        cover (osd_core_result.valid && !osd_core_result.solved && pending_q);
      end
    end
  end

endmodule
