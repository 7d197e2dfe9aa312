module imb_core_attempt
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_attempt_clear_i,
    input logic core_attempt_fold_i,

    // result of the window in the core
    input logic                    core_attempt_zero_i,
    input logic                    core_attempt_converged_i,
    input logic [      ITER_W-1:0] core_attempt_iterations_i,
    input logic [      CONF_W-1:0] core_attempt_confidence_i,
    input logic [CORRECTION_W-1:0] core_attempt_correction_i,
    input logic                    core_attempt_solved_i,
    input logic [  OSD_COST_W-1:0] core_attempt_cost_i,
    input logic [    ERASED_W-1:0] core_attempt_erased_i,

    // earlier windows of the attempt combined with it
    output logic                    attempt_core_converged_o,
    output logic [      ITER_W-1:0] attempt_core_iterations_o,
    output logic [      CONF_W-1:0] attempt_core_confidence_o,
    output logic [CORRECTION_W-1:0] attempt_core_correction_o,
    output logic                    attempt_core_osd_o,
    output logic [  OSD_COST_W-1:0] attempt_core_osd_cost_o,
    output logic [    ERASED_W-1:0] attempt_core_erased_o
);

  logic                    converged_q;
  logic [      ITER_W-1:0] iterations_q;
  logic [      CONF_W-1:0] confidence_q;
  logic [CORRECTION_W-1:0] correction_q;
  logic                    solved_any_q;
  logic                    resolved_q;
  logic [  OSD_COST_W-1:0] cost_q;
  logic [    ERASED_W-1:0] erased_q;

  logic                    window_converged;
  logic [      ITER_W-1:0] window_iterations;
  logic [      CONF_W-1:0] window_confidence;
  logic [CORRECTION_W-1:0] window_correction;
  logic                    window_solved;
  logic                    window_resolved;
  logic [  OSD_COST_W-1:0] window_cost;

  logic                    converged;
  logic [      ITER_W-1:0] iterations;
  logic [      CONF_W-1:0] confidence;
  logic [CORRECTION_W-1:0] correction;
  logic                    solved_any;
  logic                    resolved;
  logic [  OSD_COST_W-1:0] cost;
  logic [      ERASED_W:0] erased_sum;
  logic [    ERASED_W-1:0] erased;

  // a window decided at iteration zero adds the identity
  assign window_converged = core_attempt_zero_i || core_attempt_converged_i;
  assign window_iterations = core_attempt_zero_i ? '0 : core_attempt_iterations_i;
  assign window_confidence = core_attempt_zero_i ? CONF_W'(CONF_FULL) : core_attempt_confidence_i;
  assign window_correction = core_attempt_zero_i ? '0 : core_attempt_correction_i;
  assign window_solved = !core_attempt_zero_i && core_attempt_solved_i;
  assign window_resolved = window_converged || window_solved;
  assign window_cost = window_solved ? core_attempt_cost_i : '0;

  // combine
  assign converged = converged_q && window_converged;
  assign iterations = (window_iterations > iterations_q) ? window_iterations : iterations_q;
  assign confidence = (window_confidence < confidence_q) ? window_confidence : confidence_q;
  assign correction = correction_q ^ window_correction;
  assign solved_any = solved_any_q || window_solved;
  assign resolved = resolved_q && window_resolved;
  assign cost = (window_cost > cost_q) ? window_cost : cost_q;
  assign erased_sum = (ERASED_W + 1)'(erased_q) + (ERASED_W + 1)'(core_attempt_erased_i);
  assign erased = erased_sum[ERASED_W] ? ERASED_MAX : erased_sum[ERASED_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      converged_q  <= 1'b1;
      iterations_q <= '0;
      confidence_q <= CONF_W'(CONF_FULL);
      correction_q <= '0;
      solved_any_q <= 1'b0;
      resolved_q   <= 1'b1;
      cost_q       <= '0;
      erased_q     <= '0;
    end else if (core_attempt_clear_i) begin
      converged_q  <= 1'b1;
      iterations_q <= '0;
      confidence_q <= CONF_W'(CONF_FULL);
      correction_q <= '0;
      solved_any_q <= 1'b0;
      resolved_q   <= 1'b1;
      cost_q       <= '0;
      erased_q     <= '0;
    end else if (core_attempt_fold_i) begin
      converged_q  <= converged;
      iterations_q <= iterations;
      confidence_q <= confidence;
      correction_q <= correction;
      solved_any_q <= solved_any;
      resolved_q   <= resolved;
      cost_q       <= cost;
      erased_q     <= erased;
    end
  end

  assign attempt_core_converged_o  = converged;
  assign attempt_core_iterations_o = iterations;
  assign attempt_core_confidence_o = confidence;
  assign attempt_core_correction_o = correction;
  assign attempt_core_osd_o        = resolved && solved_any;
  assign attempt_core_osd_cost_o   = cost;
  assign attempt_core_erased_o     = erased;

endmodule
