module imb_benes
  import imb_pkg::*;
#(
    parameter bit          INVERSE = 1'b0,
    parameter int unsigned WIDTH   = 1
) (
    input  logic [PERM_SETTING_W-1:0]            setting_i,
    input  logic [         Z_MAX-1:0][WIDTH-1:0] data_i,
    output logic [         Z_MAX-1:0][WIDTH-1:0] data_o
);

  localparam int unsigned SWITCHES = BENES_N / 2;

  typedef logic [BENES_N-1:0][WIDTH-1:0] lanes_t;

  lanes_t level[BENES_STAGES+1];

  // lanes past Z_MAX enter as 0
  for (genvar lane = 0; lane < BENES_N; lane++) begin : g_input
    if (lane < Z_MAX) begin : g_live
      assign level[0][lane] = data_i[lane];
    end else begin : g_pad
      assign level[0][lane] = '0;
    end
  end

  // switch levels, stage order reversed for the inverse
  for (genvar step = 0; step < BENES_STAGES; step++) begin : g_level
    localparam int unsigned STAGE = INVERSE ? BENES_STAGES - 1 - step : step;
    localparam int unsigned DISTANCE = (STAGE < BENES_LOG - 1) ? STAGE : 2 * BENES_LOG - 2 - STAGE;

    for (genvar k = 0; k < SWITCHES; k++) begin : g_switch
      localparam int unsigned LOW = ((k >> DISTANCE) << (DISTANCE + 1)) | (k & ((1 << DISTANCE) - 1));
      localparam int unsigned HIGH = LOW + (1 << DISTANCE);

      logic exchange;

      assign exchange            = setting_i[STAGE*SWITCHES+k];
      assign level[step+1][LOW]  = exchange ? level[step][HIGH] : level[step][LOW];
      assign level[step+1][HIGH] = exchange ? level[step][LOW] : level[step][HIGH];
    end
  end

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_output
    assign data_o[lane] = level[BENES_STAGES][lane];
  end

endmodule
