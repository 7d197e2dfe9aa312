module imb_shifter
  import imb_pkg::*;
#(
    parameter int unsigned LANE_BITS      = POST_W,
    parameter bit          INVERSE        = 1'b0,
    parameter bit          CONTROLS_GIVEN = 1'b0
) (
    input  logic [  Z_MAX-1:0][LANE_BITS-1:0] data_i,
    input  logic [SHIFT_W-1:0]                shift_i,
    // Under CONTROLS_GIVEN, z - shift and the lanes below z come from
    // registers of the caller and z itself is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    Z_W-1:0]                z_i,
    input  logic [    Z_W-1:0]                wrap_i,
    input  logic [  Z_MAX-1:0]                lane_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  Z_MAX-1:0][LANE_BITS-1:0] data_o
);

  typedef logic [Z_MAX-1:0][LANE_BITS-1:0] lanes_t;

  // The rotation by s over z lanes is the union of two plain shifts of the
  // full word, one by s and one by z - s. Each lane then takes the one shift
  // that holds its source, which keeps the mux depth at log2 stages.
  logic   [  Z_W-1:0] wrap_amount;
  lanes_t             down_stage      [Z_W+1];
  lanes_t             up_stage        [Z_W+1];
  logic   [  Z_W-1:0] down_amount;
  logic   [  Z_W-1:0] up_amount;
  lanes_t             down_word;
  lanes_t             up_word;
  logic   [Z_MAX-1:0] lane_active;
  logic   [Z_MAX-1:0] lane_takes_down;

  if (CONTROLS_GIVEN) begin : g_wrap_given
    assign wrap_amount = wrap_i;
  end else begin : g_wrap_local
    assign wrap_amount = z_i - Z_W'(shift_i);
  end

  // shift amounts per direction
  if (INVERSE) begin : g_inverse_amount
    assign down_amount = wrap_amount;
    assign up_amount   = Z_W'(shift_i);
  end else begin : g_forward_amount
    assign down_amount = Z_W'(shift_i);
    assign up_amount   = wrap_amount;
  end

  // barrel stages
  assign down_stage[0] = data_i;
  assign up_stage[0]   = data_i;

  for (genvar stage = 0; stage < Z_W; stage++) begin : g_stage
    localparam int unsigned STEP_LANES = 1 << stage;

    if (STEP_LANES < Z_MAX) begin : g_shift
      assign down_stage[stage+1] = down_amount[stage]
                                 ? lanes_t'(down_stage[stage] >> (STEP_LANES * LANE_BITS))
                                 : down_stage[stage];
      assign up_stage[stage+1]   = up_amount[stage]
                                 ? lanes_t'(up_stage[stage] << (STEP_LANES * LANE_BITS))
                                 : up_stage[stage];
    end else begin : g_clear
      assign down_stage[stage+1] = down_amount[stage] ? '0 : down_stage[stage];
      assign up_stage[stage+1]   = up_amount[stage] ? '0 : up_stage[stage];
    end
  end

  assign down_word = down_stage[Z_W];
  assign up_word   = up_stage[Z_W];

  // per-lane select
  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
    if (CONTROLS_GIVEN) begin : g_active_given
      assign lane_active[lane] = lane_valid_i[lane];
    end else begin : g_active_local
      assign lane_active[lane] = Z_W'(lane) < z_i;
    end

    if (INVERSE) begin : g_inverse_select
      assign lane_takes_down[lane] = Z_W'(lane) < Z_W'(shift_i);
    end else begin : g_forward_select
      assign lane_takes_down[lane] = Z_W'(lane) < wrap_amount;
    end

    assign data_o[lane] = !lane_active[lane] ? '0
                        : lane_takes_down[lane] ? down_word[lane]
                        : up_word[lane];
  end

endmodule
