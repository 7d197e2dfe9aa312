module imb_core_osd
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_osd_clear_i,

    // residual from the check-only sweep, stage 2
    input  logic             [ROW_W-1:0] core_osd_sweep_row_s2_i,
    input  logic                         core_osd_sweep_valid_s2_i,
    input  lane_mask_t                   core_osd_lane_valid_i,
    input  lane_mask_t                   conv_osd_parity_s2_i,
    output window_syndrome_t             osd_core_residual_o,

    // result of the pass
    input  logic                                 core_osd_active_i,
    input  logic             [LOGICAL_CNT_W-1:0] core_osd_logicals_i,
    input  osd_result_t                          osd_core_result_i,
    input  window_syndrome_t                     osd_core_patch_i,
    output logic                                 osd_core_done_o,
    output logic                                 osd_core_solved_o,
    output logic             [   OSD_COST_W-1:0] osd_core_cost_o,
    output logic             [ CORRECTION_W-1:0] osd_core_correction_o,
    output window_syndrome_t                     osd_carry_patch_o
);

  window_syndrome_t                    residual_q;
  logic                                done_q;
  logic                                solved_q;
  logic             [  OSD_COST_W-1:0] cost_q;
  logic             [CORRECTION_W-1:0] correction_q;
  logic                                take;
  logic                                result_solved;
  logic             [CORRECTION_W-1:0] logical_loaded;
  logic             [CORRECTION_W-1:0] result_correction;

  // Every issue of the sweep rewrites its row. Rows at or above MB are never
  // issued and stay zero from the clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residual_q <= '0;
    end else if (core_osd_clear_i) begin
      residual_q <= '0;
    end else if (core_osd_sweep_valid_s2_i) begin
      for (int unsigned r = 0; r < MB_MAX; r++) begin
        if (core_osd_sweep_row_s2_i == ROW_W'(r)) begin
          residual_q[r] <= conv_osd_parity_s2_i & core_osd_lane_valid_i;
        end
      end
    end
  end

  assign osd_core_residual_o = residual_q;

  // result of the window
  assign take = core_osd_active_i && osd_core_result_i.valid;
  assign result_solved = take && osd_core_result_i.solved;

  // The pass has no logical count of its own, so the bits of unloaded
  // logicals are cleared here, as the confidence unit does for its parity.
  always_comb begin
    for (int unsigned logical = 0; logical < CORRECTION_W; logical++) begin
      logical_loaded[logical] = (LOGICAL_CNT_W'(logical) < core_osd_logicals_i);
    end
  end

  assign result_correction = result_solved ? (osd_core_result_i.correction & logical_loaded) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      solved_q <= 1'b0;
      cost_q <= '0;
      correction_q <= '0;
    end else if (core_osd_clear_i) begin
      done_q <= 1'b0;
      solved_q <= 1'b0;
      cost_q <= '0;
      correction_q <= '0;
    end else if (take) begin
      done_q <= 1'b1;
      solved_q <= osd_core_result_i.solved;
      cost_q <= osd_core_result_i.solved ? osd_core_result_i.cost : '0;
      correction_q <= result_correction;
    end
  end

  // The token of a job or final window is loaded in the result cycle itself,
  // so the result bypasses its register then.
  assign osd_core_done_o = done_q;
  assign osd_core_solved_o = take ? result_solved : solved_q;
  assign osd_core_cost_o = take ? (result_solved ? osd_core_result_i.cost : '0) : cost_q;
  assign osd_core_correction_o = take ? result_correction : correction_q;

  // the patch of a failed pass, or of an earlier window, is never applied
  assign osd_carry_patch_o = solved_q ? osd_core_patch_i : '0;

endmodule
