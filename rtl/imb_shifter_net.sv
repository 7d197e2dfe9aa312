module imb_shifter_net
  import imb_pkg::*;
#(
    // the inverse shifts take z - shift and the lanes below z from the caller's registers
    parameter bit CONTROLS_GIVEN = 1'b0
) (
    input logic           clk_i,
    // reset feeds only the bound checker, the stage 2 words are data flops
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Z_W-1:0] z_i,

    // forward: posterior words to check lanes, registered into stage 2
    input  logic                                fwd_valid_s1_i,
    input  post_word_t [SLOTS-1:0]              fwd_word_s1_i,
    input  logic       [SLOTS-1:0][SHIFT_W-1:0] fwd_shift_s1_i,
    output post_word_t [SLOTS-1:0]              fwd_word_s2_o,

    // forward networks of the permutation slot positions
    input logic [PERM_SLOTS-1:0]                     fwd_perm_s1_i,
    input logic [PERM_SLOTS-1:0][PERM_SETTING_W-1:0] fwd_setting_s1_i,

    // inverse: deltas back to column lanes, combinational in stage 4
    input  delta_word_t [SLOTS-1:0]              inv_delta_s4_i,
    input  logic        [SLOTS-1:0][SHIFT_W-1:0] inv_shift_s4_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [SLOTS-1:0][    Z_W-1:0] inv_wrap_s4_i,
    input  lane_mask_t                           inv_lane_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output delta_word_t [SLOTS-1:0]              inv_delta_s4_o,

    // inverse networks of the permutation slot positions, check lane activity is mask and lane < z
    input logic       [PERM_SLOTS-1:0]                     inv_perm_s4_i,
    input logic       [PERM_SLOTS-1:0][PERM_SETTING_W-1:0] inv_setting_s4_i,
    input lane_mask_t [PERM_SLOTS-1:0]                     inv_active_s4_i
);

  post_word_t [SLOTS-1:0] fwd_word_s1;
  post_word_t [SLOTS-1:0] fwd_word_s2_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    post_word_t  fwd_shifted_s1;
    delta_word_t inv_shifted_s4;

    imb_shifter #(
        .LANE_BITS(POST_W),
        .INVERSE  (1'b0)
    ) u_fwd_shifter (
        .data_i      (fwd_word_s1_i[slot]),
        .shift_i     (fwd_shift_s1_i[slot]),
        .z_i         (z_i),
        .wrap_i      ('0),
        .lane_valid_i('0),
        .data_o      (fwd_shifted_s1)
    );

    imb_shifter #(
        .LANE_BITS     (DELTA_W),
        .INVERSE       (1'b1),
        .CONTROLS_GIVEN(CONTROLS_GIVEN)
    ) u_inv_shifter (
        .data_i      (inv_delta_s4_i[slot]),
        .shift_i     (inv_shift_s4_i[slot]),
        .z_i         (z_i),
        .wrap_i      (inv_wrap_s4_i[slot]),
        .lane_valid_i(inv_lane_valid_i),
        .data_o      (inv_shifted_s4)
    );

    if (slot >= PERM_FIRST_SLOT) begin : g_perm
      localparam int unsigned PERM = slot - PERM_FIRST_SLOT;

      post_word_t  fwd_routed_s1;
      delta_word_t inv_active_delta_s4;
      delta_word_t inv_routed_s4;

      imb_benes #(
          .INVERSE(1'b0),
          .WIDTH  (POST_W)
      ) u_fwd_benes (
          .setting_i(fwd_setting_s1_i[PERM]),
          .data_i   (fwd_word_s1_i[slot]),
          .data_o   (fwd_routed_s1)
      );

      // inactive check lanes send 0
      for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
        assign inv_active_delta_s4[lane] = inv_active_s4_i[PERM][lane] ? inv_delta_s4_i[slot][lane] : '0;
      end

      // every output lane is a DEM column, so no mask by z follows the network
      imb_benes #(
          .INVERSE(1'b1),
          .WIDTH  (DELTA_W)
      ) u_inv_benes (
          .setting_i(inv_setting_s4_i[PERM]),
          .data_i   (inv_active_delta_s4),
          .data_o   (inv_routed_s4)
      );

      assign fwd_word_s1[slot]    = fwd_perm_s1_i[PERM] ? fwd_routed_s1 : fwd_shifted_s1;
      assign inv_delta_s4_o[slot] = inv_perm_s4_i[PERM] ? inv_routed_s4 : inv_shifted_s4;
    end else begin : g_circulant
      assign fwd_word_s1[slot]    = fwd_shifted_s1;
      assign inv_delta_s4_o[slot] = inv_shifted_s4;
    end
  end

  // stage 2 register
  always_ff @(posedge clk_i) begin
    if (fwd_valid_s1_i) begin
      fwd_word_s2_q <= fwd_word_s1;
    end
  end

  assign fwd_word_s2_o = fwd_word_s2_q;

endmodule
