module imb_cn_array
  import imb_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NORM_W-1:0] norm_i,
    input logic              core_cn_clear_i,

    // stage 2 inputs
    input logic                        core_cn_valid_s2_i,
    input logic       [     ROW_W-1:0] core_cn_layer_s2_i,
    input logic       [     SLOTS-1:0] core_cn_slot_valid_s2_i,
    input lane_mask_t                  core_cn_lane_valid_s2_i,
    input logic       [PERM_SLOTS-1:0] core_cn_perm_s2_i,
    input lane_mask_t [PERM_SLOTS-1:0] core_cn_perm_active_s2_i,
    input lane_mask_t                  core_cn_syndrome_s2_i,
    input post_word_t [     SLOTS-1:0] shift_cn_word_s2_i,

    // stage 4 outputs, check lane order
    output logic                    cn_core_valid_s4_o,
    output delta_word_t [SLOTS-1:0] cn_core_delta_s4_o
);

  layer_state_t                             state_cn_word_s2;
  logic                                     state_cn_valid_s2;
  logic                                     cn_state_write_s2;

  logic                                     cn_valid_s3_q;
  logic                                     cn_write_s3_q;
  logic         [     ROW_W-1:0]            cn_layer_s3_q;
  logic         [    NORM_W-1:0]            cn_norm_s3_q;
  logic         [     SLOTS-1:0]            cn_slot_valid_s3_q;
  lane_mask_t                               cn_lane_valid_s3_q;
  logic         [PERM_SLOTS-1:0]            cn_perm_s3_q;
  lane_mask_t   [PERM_SLOTS-1:0]            cn_perm_active_s3_q;
  layer_state_t                             cn_state_word_s3;

  logic                                     cn_valid_s4_q;
  delta_t       [     Z_MAX-1:0][SLOTS-1:0] cnp_delta_s4;

  // Layers still in flight when a clear arrives belong to the job that is ending, so they are
  // kept from writing state or marking their layer valid for the next job.
  assign cn_state_write_s2 = core_cn_valid_s2_i && !core_cn_clear_i;

  // stage 3 control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn_valid_s3_q <= 1'b0;
      cn_write_s3_q <= 1'b0;
    end else begin
      cn_valid_s3_q <= core_cn_valid_s2_i;
      cn_write_s3_q <= cn_state_write_s2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn_layer_s3_q <= '0;
      cn_norm_s3_q <= NORM_RESET;
      cn_slot_valid_s3_q <= '0;
      cn_lane_valid_s3_q <= '0;
      cn_perm_s3_q <= '0;
      cn_perm_active_s3_q <= '0;
    end else if (core_cn_valid_s2_i) begin
      cn_layer_s3_q <= core_cn_layer_s2_i;
      cn_norm_s3_q <= norm_i;
      cn_slot_valid_s3_q <= core_cn_slot_valid_s2_i;
      cn_lane_valid_s3_q <= core_cn_lane_valid_s2_i;
      cn_perm_s3_q <= core_cn_perm_s2_i;
      cn_perm_active_s3_q <= core_cn_perm_active_s2_i;
    end
  end

  // stage 4 control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn_valid_s4_q <= 1'b0;
    end else begin
      cn_valid_s4_q <= cn_valid_s3_q;
    end
  end

  assign cn_core_valid_s4_o = cn_valid_s4_q;

  // check state
  imb_check_state u_check_state (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cn_state_clear_i         (core_cn_clear_i),
      .cn_state_read_layer_s2_i (core_cn_layer_s2_i),
      .state_cn_read_word_s2_o  (state_cn_word_s2),
      .state_cn_read_valid_s2_o (state_cn_valid_s2),
      .cn_state_write_valid_s3_i(cn_write_s3_q),
      .cn_state_write_layer_s3_i(cn_layer_s3_q),
      .cn_state_write_word_s3_i (cn_state_word_s3)
  );

  // check processors
  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
    post_t        [SLOTS-1:0] lane_post_s2;
    check_state_t             lane_state_s2;
    logic         [SLOTS-1:0] lane_active_s2;
    logic         [SLOTS-1:0] lane_active_s3;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign lane_post_s2[slot] = shift_cn_word_s2_i[slot][lane];
    end

    // per-input activity: a circulant slot by its valid bit, a permutation slot by its own lane mask
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_active
      if (slot < PERM_FIRST_SLOT) begin : g_circulant
        assign lane_active_s2[slot] = core_cn_slot_valid_s2_i[slot] && core_cn_lane_valid_s2_i[lane];
        assign lane_active_s3[slot] = cn_slot_valid_s3_q[slot] && cn_lane_valid_s3_q[lane];
      end else begin : g_perm
        assign lane_active_s2[slot] = core_cn_perm_s2_i[slot-PERM_FIRST_SLOT]
                                    ? core_cn_perm_active_s2_i[slot-PERM_FIRST_SLOT][lane]
                                    : core_cn_slot_valid_s2_i[slot] && core_cn_lane_valid_s2_i[lane];
        assign lane_active_s3[slot] = cn_perm_s3_q[slot-PERM_FIRST_SLOT]
                                    ? cn_perm_active_s3_q[slot-PERM_FIRST_SLOT][lane]
                                    : cn_slot_valid_s3_q[slot] && cn_lane_valid_s3_q[lane];
      end
    end

    // A layer without state in this job reads as all zero, which expands to zero messages.
    assign lane_state_s2 = state_cn_valid_s2 ? state_cn_word_s2[lane] : '0;

    imb_cnp u_cnp (
        .clk_i                  (clk_i),
        .array_cnp_norm_s3_i    (cn_norm_s3_q),
        .array_cnp_load_s2_i    (core_cn_valid_s2_i),
        .array_cnp_post_s2_i    (lane_post_s2),
        .array_cnp_active_s2_i  (lane_active_s2),
        .array_cnp_syndrome_s2_i(core_cn_syndrome_s2_i[lane]),
        .array_cnp_state_s2_i   (lane_state_s2),
        .array_cnp_load_s3_i    (cn_valid_s3_q),
        .array_cnp_active_s3_i  (lane_active_s3),
        .cnp_array_state_s3_o   (cn_state_word_s3[lane]),
        .cnp_array_delta_s4_o   (cnp_delta_s4[lane])
    );
  end

  // lane-major to slot-major
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        cn_core_delta_s4_o[slot][lane] = cnp_delta_s4[lane][slot];
      end
    end
  end

endmodule
