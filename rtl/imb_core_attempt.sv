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

    // earlier windows of the attempt combined with it
    output logic                    attempt_core_converged_o,
    output logic [      ITER_W-1:0] attempt_core_iterations_o,
    output logic [      CONF_W-1:0] attempt_core_confidence_o,
    output logic [CORRECTION_W-1:0] attempt_core_correction_o
);

  logic                    converged_q;
  logic [      ITER_W-1:0] iterations_q;
  logic [      CONF_W-1:0] confidence_q;
  logic [CORRECTION_W-1:0] correction_q;

  logic                    window_converged;
  logic [      ITER_W-1:0] window_iterations;
  logic [      CONF_W-1:0] window_confidence;
  logic [CORRECTION_W-1:0] window_correction;

  logic                    converged;
  logic [      ITER_W-1:0] iterations;
  logic [      CONF_W-1:0] confidence;
  logic [CORRECTION_W-1:0] correction;

  // a window decided at iteration zero adds the identity
  assign window_converged = core_attempt_zero_i || core_attempt_converged_i;
  assign window_iterations = core_attempt_zero_i ? '0 : core_attempt_iterations_i;
  assign window_confidence = core_attempt_zero_i ? CONF_W'(CONF_FULL) : core_attempt_confidence_i;
  assign window_correction = core_attempt_zero_i ? '0 : core_attempt_correction_i;

  // combine
  assign converged = converged_q && window_converged;
  assign iterations = (window_iterations > iterations_q) ? window_iterations : iterations_q;
  assign confidence = (window_confidence < confidence_q) ? window_confidence : confidence_q;
  assign correction = correction_q ^ window_correction;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      converged_q  <= 1'b1;
      iterations_q <= '0;
      confidence_q <= CONF_W'(CONF_FULL);
      correction_q <= '0;
    end else if (core_attempt_clear_i) begin
      converged_q  <= 1'b1;
      iterations_q <= '0;
      confidence_q <= CONF_W'(CONF_FULL);
      correction_q <= '0;
    end else if (core_attempt_fold_i) begin
      converged_q  <= converged;
      iterations_q <= iterations;
      confidence_q <= confidence;
      correction_q <= correction;
    end
  end

  assign attempt_core_converged_o  = converged;
  assign attempt_core_iterations_o = iterations;
  assign attempt_core_confidence_o = confidence;
  assign attempt_core_correction_o = correction;

endmodule
