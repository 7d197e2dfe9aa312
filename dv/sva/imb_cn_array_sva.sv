module imb_cn_array_sva
  import imb_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    core_cn_clear_i,
  input logic                    core_cn_valid_s2_i,
  input logic [ROW_W-1:0]        core_cn_layer_s2_i,
  input logic [SLOTS-1:0]        core_cn_slot_valid_s2_i,
  input lane_mask_t              core_cn_lane_valid_s2_i,
  input logic                    cn_core_valid_s4_o,
  input delta_word_t [SLOTS-1:0] cn_core_delta_s4_o,
  input logic                    cn_valid_s3_q,
  input logic                    cn_write_s3_q,
  input logic [ROW_W-1:0]        cn_layer_s3_q,
  input logic [NORM_W-1:0]       cn_norm_s3_q,
  input logic [SLOTS-1:0]        cn_slot_valid_s3_q,
  input lane_mask_t              cn_lane_valid_s3_q,
  input logic [PERM_SLOTS-1:0]   core_cn_perm_s2_i,
  input lane_mask_t [PERM_SLOTS-1:0] core_cn_perm_active_s2_i,
  input logic [PERM_SLOTS-1:0]   cn_perm_s3_q,
  input lane_mask_t [PERM_SLOTS-1:0] cn_perm_active_s3_q,
  input layer_state_t            cn_state_word_s3
);

  localparam int signed DELTA_LIMIT = 2 * MAG_MAX;

  lane_mask_t [SLOTS-1:0] active_s3;
  lane_mask_t [SLOTS-1:0] active_s4_q;
  logic             inactive_delta_s4;
  logic             delta_range_s4;
  logic             min_order_s3;
  logic             index_range_s3;
  logic             inactive_sign_s3;
  logic             index_inactive_s3;
  logic             issue_known_s2;
  logic             control_known;

  // edge activity of the layer: a circulant slot by its valid bit and z, a permutation slot by its mask
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      active_s3[slot] = cn_slot_valid_s3_q[slot] ? cn_lane_valid_s3_q : '0;
      if ((slot >= PERM_FIRST_SLOT) && cn_perm_s3_q[slot-PERM_FIRST_SLOT]) begin
        active_s3[slot] = cn_perm_active_s3_q[slot-PERM_FIRST_SLOT];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cn_valid_s3_q) begin
      active_s4_q <= active_s3;
    end
  end

  assign issue_known_s2 = !$isunknown(
      {core_cn_layer_s2_i, core_cn_slot_valid_s2_i, core_cn_lane_valid_s2_i, core_cn_perm_s2_i,
       core_cn_perm_active_s2_i}
  );
  assign control_known = !$isunknown({cn_valid_s3_q, cn_core_valid_s4_o, core_cn_clear_i});

  // output deltas
  always_comb begin
    inactive_delta_s4 = 1'b0;
    delta_range_s4 = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (!active_s4_q[slot][lane] && (cn_core_delta_s4_o[slot][lane] != '0)) begin
          inactive_delta_s4 = 1'b1;
        end
        if ((int'(cn_core_delta_s4_o[slot][lane]) > DELTA_LIMIT)
            || (int'(cn_core_delta_s4_o[slot][lane]) < -DELTA_LIMIT)) begin
          delta_range_s4 = 1'b1;
        end
      end
    end
  end

  // written check state
  always_comb begin
    min_order_s3 = 1'b0;
    index_range_s3 = 1'b0;
    inactive_sign_s3 = 1'b0;
    index_inactive_s3 = 1'b0;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      logic [SLOTS-1:0] lane_active;
      for (int slot = 0; slot < SLOTS; slot++) begin
        lane_active[slot] = active_s3[slot][lane];
      end
      if (cn_state_word_s3[lane].min1 > cn_state_word_s3[lane].min2) begin
        min_order_s3 = 1'b1;
      end
      if (int'(cn_state_word_s3[lane].index) >= SLOTS) begin
        index_range_s3 = 1'b1;
      end
      if ((cn_state_word_s3[lane].signs & ~lane_active) != '0) begin
        inactive_sign_s3 = 1'b1;
      end
      if ((lane_active != '0)
          && ((int'(cn_state_word_s3[lane].index) >= SLOTS)
              || !lane_active[cn_state_word_s3[lane].index])) begin
        index_inactive_s3 = 1'b1;
      end
    end
  end

  // layer hazard
  a_no_read_of_written_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (core_cn_valid_s2_i && cn_write_s3_q) |-> (core_cn_layer_s2_i != cn_layer_s3_q));

  a_layer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_cn_valid_s2_i |-> (int'(core_cn_layer_s2_i) < MB_MAX));

  a_norm_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cn_valid_s3_q |-> ((cn_norm_s3_q >= NORM_W'(1)) && (cn_norm_s3_q <= NORM_W'(16))));

  // a permutation slot connects only check lanes below z
  for (genvar k = 0; k < PERM_SLOTS; k++) begin : g_perm
    a_perm_lanes_below_z :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_cn_valid_s2_i && core_cn_perm_s2_i[k] |-> ((core_cn_perm_active_s2_i[k] & ~core_cn_lane_valid_s2_i) == '0));
  end

  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_cn_valid_s2_i |-> issue_known_s2);

  // pipeline timing
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_known);

  a_valid_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_cn_valid_s2_i |-> ##2 cn_core_valid_s4_o);

  a_valid_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_valid_s3_q |=> cn_core_valid_s4_o);

  a_bubble_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cn_valid_s3_q |=> !cn_core_valid_s4_o);

  a_write_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_write_s3_q |-> cn_valid_s3_q);

  // deltas
  a_inactive_delta_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cn_core_valid_s4_o |-> !inactive_delta_s4);

  a_delta_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_core_valid_s4_o |-> !delta_range_s4);

  // written state
  a_state_min_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_write_s3_q |-> !min_order_s3);

  a_state_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_write_s3_q |-> !index_range_s3);

  a_state_inactive_sign :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_write_s3_q |-> !inactive_sign_s3);

  a_state_index_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cn_write_s3_q |-> !index_inactive_s3);

  // coverage
  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_cn_valid_s2_i && cn_valid_s3_q);

  // The core starts a job only after the previous one has drained, so a clear never
  // meets a layer in flight; this replaces a cover that no test could reach.
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_cn_clear_i |-> !(core_cn_valid_s2_i || cn_valid_s3_q));

  c_full_scale_delta :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cn_core_valid_s4_o && (cn_core_delta_s4_o[0][0] == delta_t'(DELTA_LIMIT)));

endmodule
