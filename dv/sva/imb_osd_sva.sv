module imb_osd_sva
  import imb_pkg::*;
(
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input osd_start_t                                              core_osd_start_i,
    input logic                                                    core_osd_abort_i,
    input osd_result_t                                             osd_core_result_o,
    input window_syndrome_t                                        osd_core_patch_o,
    input osd_event_t                                              osd_core_event_o,
    input osd_group_t                                              select_build_group,
    input logic                                                    sequencer_idle,
    input logic                                                    osd_elim_step,
    input logic             [          OSD_GROUPS-1:0]             elim_first,
    input logic             [OSD_GROUPS*OSD_GROUP-1:0][CHECKS-1:0] elim_column_q,
    input logic             [              CHECKS-1:0]             elim_current,
    input logic                                                    elim_current_valid,
    input logic             [               K_MAX-1:0]             elim_current_combination,
    input logic             [              CHECKS-1:0]             elim_residual_q,
    input logic             [               K_MAX-1:0]             elim_residual_combination_q,
    input logic             [              CHECKS-1:0]             elim_pivot_check,
    input logic                                                    elim_sweep_valid,
    input logic                                                    elim_sweep_solved,
    input logic             [               K_MAX-1:0]             sweep_build_winner
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned SELECT_CYCLES = 7;
  localparam int unsigned COST_BOUND = K_MAX * QMAG_MAX;
  localparam int unsigned STORE = OSD_GROUPS * OSD_GROUP;

  // reference schedule of the open pass
  logic              pass_open_q;
  logic [ AGE_W-1:0] pass_age_q;
  logic [ AGE_W-1:0] pass_due_q;
  logic [ AGE_W-1:0] group_first_q;
  logic [ AGE_W-1:0] group_last_q;
  logic [ AGE_W-1:0] start_groups;
  logic [ AGE_W-1:0] start_cols;

  // elimination bookkeeping
  logic [ AGE_W-1:0] step_index_q;
  logic [ K_MAX-1:0] nonpivot_mask_q;
  logic [ K_MAX-1:0] own_bit;
  logic              step_valid;
  logic              step_nonpivot;
  logic              step_pivot;
  logic              pivot_one_hot;
  logic              pivot_step_q;
  logic [CHECKS-1:0] pivot_check_q;
  logic [ STORE-1:0] live;
  logic              invalid_step_q;
  logic [CHECKS-1:0] residual_previous_q;

  assign start_groups = (AGE_W'(core_osd_start_i.k) + AGE_W'(OSD_GROUP - 1)) >> $clog2(OSD_GROUP);

  // the DEM word walks as one more block-column
  assign start_cols   = AGE_W'(core_osd_start_i.nb) + AGE_W'(core_osd_start_i.dem);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= 1'b0;
      pass_age_q <= '0;
      pass_due_q <= '0;
      group_first_q <= '0;
      group_last_q <= '0;
    end else if (core_osd_start_i.valid) begin
      pass_open_q <= 1'b1;
      pass_age_q <= AGE_W'(1);
      pass_due_q <= AGE_W'(OSD_FIXED_CYCLES) + start_cols + AGE_W'(core_osd_start_i.k) + (start_groups << 1);
      group_first_q <= start_cols + AGE_W'(SELECT_CYCLES);
      group_last_q <= start_cols + AGE_W'(SELECT_CYCLES) + start_groups - 1'b1;
    end else if (core_osd_abort_i) begin
      pass_open_q <= 1'b0;
    end else if (pass_open_q) begin
      pass_open_q <= !osd_core_result_o.valid;
      pass_age_q  <= pass_age_q + 1'b1;
    end
  end

  // start protocol
  a_start_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_start_i.valid |-> (core_osd_start_i.k >= OSD_K_W'(1))
                               && (core_osd_start_i.k <= OSD_K_W'(K_MAX))
                               && (core_osd_start_i.order <= OSD_ORDER_W'(OSD_ORDER_MAX))
                               && (core_osd_start_i.nb >= NB_W'(1))
                               && (core_osd_start_i.nb <= NB_W'(NB_MAX))
                               && (core_osd_start_i.mb >= MB_W'(1))
                               && (core_osd_start_i.z >= Z_W'(2))
                               && (core_osd_start_i.z <= Z_W'(Z_MAX)));

  a_start_not_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(core_osd_start_i.valid && core_osd_abort_i));

  // fixed schedule
  a_result_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid |-> pass_open_q && (pass_age_q == pass_due_q));

  a_result_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_open_q && (pass_age_q == pass_due_q) |-> osd_core_result_o.valid);

  a_group_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    select_build_group.valid == (pass_open_q && (pass_age_q >= group_first_q) && (pass_age_q <= group_last_q)));

  a_abort_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_abort_i && !core_osd_start_i.valid |=> sequencer_idle && !elim_sweep_valid);

  // result fields
  a_event_with_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (osd_core_event_o.run == osd_core_result_o.valid)
    && (osd_core_event_o.solved == (osd_core_result_o.valid && osd_core_result_o.solved)));

  a_failed_result_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid && !osd_core_result_o.solved
    |-> (osd_core_result_o.cost == '0) && (osd_core_result_o.correction == '0) && (osd_core_patch_o == '0));

  a_cost_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid |-> (int'(osd_core_result_o.cost) <= COST_BOUND));

  // elimination steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_index_q <= '0;
      nonpivot_mask_q <= '0;
    end else if (core_osd_start_i.valid) begin
      step_index_q <= '0;
      nonpivot_mask_q <= '0;
    end else if (osd_elim_step) begin
      step_index_q <= step_index_q + 1'b1;
      if (step_nonpivot) begin
        nonpivot_mask_q[OSD_POS_W'(step_index_q)] <= 1'b1;
      end
    end
  end

  assign step_valid = osd_elim_step && elim_current_valid;
  assign step_nonpivot = step_valid && (elim_current == '0);
  assign step_pivot = step_valid && (elim_current != '0);
  assign pivot_one_hot = $onehot0(elim_pivot_check);

  // storage positions of the list, from the group of list position 0 up
  always_comb begin
    for (int unsigned position = 0; position < STORE; position++) begin
      live[position] = 1'b0;
      for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
        if (elim_first[group] && (position >= group * OSD_GROUP)) begin
          live[position] = 1'b1;
        end
      end
    end
  end

  assign own_bit = K_MAX'(1) << step_index_q;

  a_step_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_elim_step |-> (int'(step_index_q) < K_MAX));

  // step j combines candidate j with earlier candidates only
  a_step_combination :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid |-> ((elim_current_combination & own_bit) != '0)
                   && ((elim_current_combination & ~((own_bit << 1) - 1'b1)) == '0));

  a_pivot_is_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_elim_step |-> pivot_one_hot && ((elim_pivot_check == '0) == !step_pivot));

  // after a pivot step no later column and not the residual keep a bit in its check, and
  // a step of an empty list position changes nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pivot_step_q <= 1'b0;
      pivot_check_q <= '0;
      invalid_step_q <= 1'b0;
      residual_previous_q <= '0;
    end else begin
      pivot_step_q <= osd_elim_step && step_pivot && !core_osd_start_i.valid && !core_osd_abort_i;
      pivot_check_q <= elim_pivot_check;
      invalid_step_q <= osd_elim_step && !elim_current_valid && !core_osd_start_i.valid;
      residual_previous_q <= elim_residual_q;
    end
  end

  for (genvar position = 0; position < STORE; position++) begin : g_pivot_cleared
    a_pivot_cleared :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pivot_step_q && live[position] |-> (elim_column_q[position] & pivot_check_q) == '0);
  end

  a_residual_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pivot_step_q |-> (elim_residual_q & pivot_check_q) == '0);

  a_invalid_step_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    invalid_step_q |-> elim_residual_q == residual_previous_q);

  // x0 is zero at every non-pivot
  a_x0_on_pivots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elim_sweep_valid && elim_sweep_solved |-> (elim_residual_combination_q & nonpivot_mask_q) == '0);

  a_solved_residual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    elim_sweep_valid |-> elim_sweep_solved == (elim_residual_q == '0));

  // coverage
  logic eliminated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eliminated_q <= 1'b0;
    end else if (core_osd_start_i.valid || core_osd_abort_i || osd_core_result_o.valid) begin
      eliminated_q <= 1'b0;
    end else if (elim_sweep_valid) begin
      eliminated_q <= 1'b1;
    end
  end

  c_residual_outside_span :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid && !osd_core_result_o.solved);

  c_winner_not_x0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid && osd_core_result_o.solved && (sweep_build_winner != elim_residual_combination_q));

  c_winner_x0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid && osd_core_result_o.solved && (sweep_build_winner == elim_residual_combination_q));

  c_nonpivot_in_list :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_nonpivot);

  c_abort_in_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_osd_abort_i && select_build_group.valid);

  c_abort_in_elimination :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_osd_abort_i && osd_elim_step);

  c_abort_after_elimination :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_osd_abort_i && eliminated_q);

endmodule
