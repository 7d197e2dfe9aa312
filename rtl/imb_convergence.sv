module imb_convergence
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_conv_clear_i,

    // stage 1: iteration windows open at their first issue
    input logic core_conv_valid_s1_i,
    input logic core_conv_first_s1_i,
    input logic core_conv_parity_s1_i,

    // stage 2: checks on the hard decisions as read
    input  logic                        core_conv_valid_s2_i,
    input  logic                        core_conv_parity_s2_i,
    input  logic       [     SLOTS-1:0] core_conv_slot_valid_s2_i,
    input  lane_mask_t                  core_conv_lane_valid_s2_i,
    input  logic       [PERM_SLOTS-1:0] core_conv_perm_s2_i,
    input  lane_mask_t [PERM_SLOTS-1:0] core_conv_perm_active_s2_i,
    input  lane_mask_t                  core_conv_syndrome_s2_i,
    input  post_word_t [     SLOTS-1:0] shift_conv_word_s2_i,
    output lane_mask_t                  conv_core_parity_s2_o,

    // stage 4: committed write-backs and the last layer of an iteration
    input logic              post_conv_flip_s4_i,
    input logic              core_conv_valid_s4_i,
    input logic              core_conv_last_s4_i,
    input logic              core_conv_sweep_s4_i,
    input logic [ITER_W-1:0] core_conv_iter_s4_i,

    // verdict, registered in the cycle of the last write-back
    output logic              conv_core_verdict_valid_o,
    output logic              conv_core_converged_o,
    output logic              conv_core_sweep_o,
    output logic [ITER_W-1:0] conv_core_iter_o
);

  // At most two iterations are open at once (the current one and the
  // speculative next one), so the accumulators are indexed by iteration parity.
  localparam int unsigned OPEN = 2;

  logic       [  OPEN-1:0] unsat_q;
  logic       [  OPEN-1:0] flip_q;
  lane_mask_t [ SLOTS-1:0] active_s2;
  lane_mask_t              parity_s2;
  logic                    unsat_s2;
  logic                    parity_s4;
  logic                    flip_prev_q;
  logic                    verdict_clean;

  logic                    verdict_valid_q;
  logic                    verdict_fresh_q;
  logic                    verdict_clean_q;
  logic                    verdict_converged;
  logic                    converged_held_q;
  logic                    verdict_sweep_q;
  logic       [ITER_W-1:0] verdict_iter_q;

  assign parity_s4 = core_conv_iter_s4_i[0];

  // per-input activity, as in the check processors
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_active
    if (slot < PERM_FIRST_SLOT) begin : g_circulant
      assign active_s2[slot] = {Z_MAX{core_conv_slot_valid_s2_i[slot]}};
    end else begin : g_perm
      assign active_s2[slot] = core_conv_perm_s2_i[slot-PERM_FIRST_SLOT]
                             ? core_conv_perm_active_s2_i[slot-PERM_FIRST_SLOT]
                             : {Z_MAX{core_conv_slot_valid_s2_i[slot]}};
    end
  end

  // syndrome of the hard decisions
  always_comb begin
    parity_s2 = core_conv_syndrome_s2_i;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        parity_s2[lane] = parity_s2[lane] ^ (active_s2[slot][lane] && shift_conv_word_s2_i[slot][lane][POST_W-1]);
      end
    end
  end

  assign unsat_s2 = core_conv_valid_s2_i && |(parity_s2 & core_conv_lane_valid_s2_i);
  assign conv_core_parity_s2_o = parity_s2;

  // The flip of a write-back is registered before any use, so the flip
  // detection of stage 4 ends at a flop. It reaches the accumulators one
  // cycle late, and the flip of the last write-back enters the verdict at the
  // verdict output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_prev_q <= 1'b0;
    end else begin
      flip_prev_q <= post_conv_flip_s4_i && !core_conv_clear_i;
    end
  end

  // accumulators
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsat_q <= '0;
      flip_q  <= '0;
    end else if (core_conv_clear_i) begin
      unsat_q <= '0;
      flip_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < OPEN; p++) begin
        if (core_conv_valid_s1_i && core_conv_first_s1_i && (core_conv_parity_s1_i == 1'(p))) begin
          unsat_q[p] <= 1'b0;
          flip_q[p]  <= 1'b0;
        end else begin
          unsat_q[p] <= unsat_q[p] | (unsat_s2 && (core_conv_parity_s2_i == 1'(p)));
          flip_q[p]  <= flip_q[p] | flip_prev_q;
        end
      end
    end
  end

  // verdict, all but the flip of the last write-back
  assign verdict_clean = !unsat_q[parity_s4] && !flip_q[parity_s4] && !flip_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= core_conv_valid_s4_i && core_conv_last_s4_i && !core_conv_clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_fresh_q <= 1'b0;
    end else begin
      verdict_fresh_q <= core_conv_valid_s4_i && core_conv_last_s4_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_clean_q <= 1'b0;
      verdict_sweep_q <= 1'b0;
      verdict_iter_q  <= '0;
    end else if (core_conv_valid_s4_i && core_conv_last_s4_i) begin
      verdict_clean_q <= verdict_clean;
      verdict_sweep_q <= core_conv_sweep_s4_i;
      verdict_iter_q  <= core_conv_iter_s4_i;
    end
  end

  // held until the next verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      converged_held_q <= 1'b0;
    end else if (verdict_fresh_q) begin
      converged_held_q <= verdict_converged;
    end
  end

  assign verdict_converged = verdict_fresh_q ? (verdict_clean_q && !flip_prev_q) : converged_held_q;

  assign conv_core_verdict_valid_o = verdict_valid_q;
  assign conv_core_converged_o = verdict_converged;
  assign conv_core_sweep_o = verdict_sweep_q;
  assign conv_core_iter_o = verdict_iter_q;

endmodule
