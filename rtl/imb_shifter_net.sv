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

    // inverse: deltas back to column lanes, combinational in stage 4
    input  delta_word_t [SLOTS-1:0]              inv_delta_s4_i,
    input  logic        [SLOTS-1:0][SHIFT_W-1:0] inv_shift_s4_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [SLOTS-1:0][    Z_W-1:0] inv_wrap_s4_i,
    input  lane_mask_t                           inv_lane_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output delta_word_t [SLOTS-1:0]              inv_delta_s4_o
);

  post_word_t [SLOTS-1:0] fwd_word_s1;
  post_word_t [SLOTS-1:0] fwd_word_s2_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    imb_shifter #(
        .LANE_BITS(POST_W),
        .INVERSE  (1'b0)
    ) u_fwd_shifter (
        .data_i      (fwd_word_s1_i[slot]),
        .shift_i     (fwd_shift_s1_i[slot]),
        .z_i         (z_i),
        .wrap_i      ('0),
        .lane_valid_i('0),
        .data_o      (fwd_word_s1[slot])
    );

    imb_shifter #(
        .LANE_BITS (DELTA_W),
        .INVERSE   (1'b1),
        .CONTROLS_GIVEN(CONTROLS_GIVEN)
    ) u_inv_shifter (
        .data_i      (inv_delta_s4_i[slot]),
        .shift_i     (inv_shift_s4_i[slot]),
        .z_i         (z_i),
        .wrap_i      (inv_wrap_s4_i[slot]),
        .lane_valid_i(inv_lane_valid_i),
        .data_o      (inv_delta_s4_o[slot])
    );
  end

  // stage 2 register
  always_ff @(posedge clk_i) begin
    if (fwd_valid_s1_i) begin
      fwd_word_s2_q <= fwd_word_s1;
    end
  end

  assign fwd_word_s2_o = fwd_word_s2_q;

endmodule
