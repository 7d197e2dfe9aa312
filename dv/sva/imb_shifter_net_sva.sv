module imb_shifter_net_sva
  import imb_pkg::*;
(
  input logic                                             clk_i,
  input logic                                             rst_ni,
  input logic        [       Z_W-1:0]                     z_i,
  input logic                                             fwd_valid_s1_i,
  input post_word_t  [     SLOTS-1:0]                     fwd_word_s1_i,
  input logic        [     SLOTS-1:0][       SHIFT_W-1:0] fwd_shift_s1_i,
  input post_word_t  [     SLOTS-1:0]                     fwd_word_s2_o,
  input delta_word_t [     SLOTS-1:0]                     inv_delta_s4_i,
  input logic        [     SLOTS-1:0][       SHIFT_W-1:0] inv_shift_s4_i,
  input delta_word_t [     SLOTS-1:0]                     inv_delta_s4_o,
  input logic        [PERM_SLOTS-1:0]                     fwd_perm_s1_i,
  input logic        [PERM_SLOTS-1:0][PERM_SETTING_W-1:0] fwd_setting_s1_i,
  input logic        [PERM_SLOTS-1:0]                     inv_perm_s4_i,
  input logic        [PERM_SLOTS-1:0][PERM_SETTING_W-1:0] inv_setting_s4_i,
  input lane_mask_t  [PERM_SLOTS-1:0]                     inv_active_s4_i
);

  logic z_known;
  logic z_legal;

  typedef logic [BENES_N-1:0][BENES_LOG-1:0] route_t;

  // input lane that reaches each output lane of the forward network, taken stage by stage from the setting
  function automatic route_t network_source(logic [PERM_SETTING_W-1:0] setting);
    route_t source;
    for (int lane = 0; lane < BENES_N; lane++) begin
      source[lane] = BENES_LOG'(lane);
    end
    for (int stage = 0; stage < BENES_STAGES; stage++) begin
      int distance;
      distance = (stage < BENES_LOG - 1) ? stage : 2 * BENES_LOG - 2 - stage;
      for (int k = 0; k < BENES_N / 2; k++) begin
        int low;
        int high;
        logic [BENES_LOG-1:0] held;
        low  = ((k >> distance) << (distance + 1)) | (k % (1 << distance));
        high = low + (1 << distance);
        if (setting[stage*BENES_N/2+k]) begin
          held         = source[low];
          source[low]  = source[high];
          source[high] = held;
        end
      end
    end
    return source;
  endfunction

  assign z_known = !$isunknown(z_i);
  assign z_legal = z_known && (z_i >= Z_W'(2)) && (z_i <= Z_W'(Z_MAX));

  // reference rotation, written with a modulo because it is never synthesized
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    post_word_t            fwd_expected_s1;
    delta_word_t           inv_expected_s4;
    logic                  fwd_shift_known_s1;
    logic                  inv_shift_known_s4;
    logic                  fwd_shift_legal_s1;
    logic                  inv_shift_legal_s4;
    post_word_t            fwd_expected_s2_q;
    logic                  fwd_loaded_q;
    logic                  fwd_checked_q;
    logic        [Z_W-1:0] fwd_z_s2_q;
    logic                  fwd_high_nonzero_s2;
    logic                  inv_high_nonzero_s4;
    logic                  fwd_perm_s1;
    logic                  fwd_perm_s2;
    logic                  inv_perm_s4;

    // a permutation position routes instead of rotating when its flag is set
    if (slot >= PERM_FIRST_SLOT) begin : g_perm
      localparam int unsigned PERM = slot - PERM_FIRST_SLOT;

      route_t      fwd_source_s1;
      route_t      inv_source_s4;
      post_word_t  fwd_routed_s1;
      delta_word_t inv_routed_s4;
      post_word_t  fwd_routed_s2_q;
      logic        fwd_perm_s2_q;
      logic        fwd_route_checked_q;
      logic        fwd_route_known_s1;
      logic        inv_route_known_s4;

      assign fwd_perm_s1        = fwd_perm_s1_i[PERM] !== 1'b0;
      assign fwd_perm_s2        = fwd_perm_s2_q;
      assign inv_perm_s4        = inv_perm_s4_i[PERM] !== 1'b0;
      assign fwd_route_known_s1 = !$isunknown({fwd_perm_s1_i[PERM], fwd_setting_s1_i[PERM]});
      assign inv_route_known_s4 = !$isunknown({inv_perm_s4_i[PERM], inv_setting_s4_i[PERM], inv_active_s4_i[PERM]});
      assign fwd_source_s1      = network_source(fwd_setting_s1_i[PERM]);
      assign inv_source_s4      = network_source(inv_setting_s4_i[PERM]);

      // forward: check lane i takes DEM lane pi(i), lanes past Z_MAX enter as 0
      always_comb begin
        fwd_routed_s1 = '0;
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if (int'(fwd_source_s1[lane]) < Z_MAX) begin
            fwd_routed_s1[lane] = fwd_word_s1_i[slot][fwd_source_s1[lane]];
          end
        end
      end

      // inverse: an active check lane i sends its delta to DEM lane pi(i)
      always_comb begin
        inv_routed_s4 = '0;
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if (inv_active_s4_i[PERM][lane] && int'(inv_source_s4[lane]) < Z_MAX) begin
            inv_routed_s4[inv_source_s4[lane]] = inv_delta_s4_i[slot][lane];
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fwd_perm_s2_q <= 1'b0;
          fwd_route_checked_q <= 1'b0;
        end else if (fwd_valid_s1_i) begin
          fwd_perm_s2_q <= fwd_perm_s1;
          fwd_route_checked_q <= fwd_route_known_s1 && fwd_perm_s1_i[PERM];
        end
      end

      always_ff @(posedge clk_i) begin
        if (fwd_valid_s1_i) begin
          fwd_routed_s2_q <= fwd_routed_s1;
        end
      end

      a_fwd_route :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        fwd_route_checked_q |-> fwd_word_s2_o[slot] === fwd_routed_s2_q)
      else $error("forward network slot %0d: stage 2 word is not the routed input", slot);

      a_inv_route :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (inv_route_known_s4 && inv_perm_s4_i[PERM]) |-> inv_delta_s4_o[slot] === inv_routed_s4)
      else $error("inverse network slot %0d: output is not the routed active deltas", slot);

      // no active check lane, no delta on any DEM lane
      a_inv_idle_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (inv_perm_s4_i[PERM] === 1'b1 && inv_active_s4_i[PERM] === '0) |-> inv_delta_s4_o[slot] === '0)
      else $error("inverse network slot %0d: a DEM lane is not zero with every check lane inactive", slot);
    end else begin : g_circulant
      assign fwd_perm_s1 = 1'b0;
      assign fwd_perm_s2 = 1'b0;
      assign inv_perm_s4 = 1'b0;
    end

    assign fwd_shift_known_s1 = !$isunknown(fwd_shift_s1_i[slot]);
    assign inv_shift_known_s4 = !$isunknown(inv_shift_s4_i[slot]);
    assign fwd_shift_legal_s1 = z_legal && fwd_shift_known_s1 && (Z_W'(fwd_shift_s1_i[slot]) < z_i) && !fwd_perm_s1;
    assign inv_shift_legal_s4 = z_legal && inv_shift_known_s4 && (Z_W'(inv_shift_s4_i[slot]) < z_i) && !inv_perm_s4;

    always_comb begin
      fwd_expected_s1 = '0;
      inv_expected_s4 = '0;
      if (z_legal) begin
        for (int lane = 0; lane < Z_MAX; lane++) begin
          if (lane < int'(z_i)) begin
            fwd_expected_s1[lane] =
                fwd_word_s1_i[slot][(lane + int'(fwd_shift_s1_i[slot])) % int'(z_i)];
            inv_expected_s4[lane] =
                inv_delta_s4_i[slot][(lane + int'(z_i) - int'(inv_shift_s4_i[slot])) % int'(z_i)];
          end
        end
      end
    end

    // model of the stage 2 register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_loaded_q <= 1'b0;
        fwd_checked_q <= 1'b0;
        fwd_z_s2_q <= '0;
      end else if (fwd_valid_s1_i) begin
        fwd_loaded_q <= 1'b1;
        fwd_checked_q <= fwd_shift_legal_s1;
        fwd_z_s2_q <= z_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fwd_valid_s1_i) begin
        fwd_expected_s2_q <= fwd_expected_s1;
      end
    end

    // forward rotation and hold
    a_fwd_rotation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_checked_q |-> fwd_word_s2_o[slot] === fwd_expected_s2_q)
    else $error("forward shifter slot %0d: stage 2 word is not the rotation of its input", slot);

    // unused lanes are zero, except on a network's output
    always_comb begin
      fwd_high_nonzero_s2 = 1'b0;
      inv_high_nonzero_s4 = 1'b0;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (Z_W'(lane) >= fwd_z_s2_q) begin
          fwd_high_nonzero_s2 = fwd_high_nonzero_s2 | (fwd_word_s2_o[slot][lane] !== '0);
        end
        if (Z_W'(lane) >= z_i) begin
          inv_high_nonzero_s4 = inv_high_nonzero_s4 | (inv_delta_s4_o[slot][lane] !== '0);
        end
      end
    end

    a_fwd_lane_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (fwd_loaded_q && !fwd_perm_s2) |-> !fwd_high_nonzero_s2)
    else $error("forward shifter slot %0d: a lane at or above z is not zero", slot);

    a_inv_lane_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (z_known && !inv_perm_s4) |-> !inv_high_nonzero_s4)
    else $error("inverse shifter slot %0d: a lane at or above z is not zero", slot);

    // inverse rotation
    a_inv_rotation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      inv_shift_legal_s4 |-> inv_delta_s4_o[slot] === inv_expected_s4)
    else $error("inverse shifter slot %0d: output is not the rotation of its input", slot);
  end

endmodule
