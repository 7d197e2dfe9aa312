module imb_posterior
  import imb_pkg::*;
(
    input logic clk_i,
    // reset feeds only the bound checker, the posteriors are data flops
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // initialization, one block-column per cycle
    input logic                   core_post_init_valid_i,
    input logic       [COL_W-1:0] core_post_init_col_i,
    input post_word_t             core_post_init_word_i,

    // crossbar read, combinational, with the DEM lanes a carry leaves out
    input  logic       [SLOTS-1:0][COL_W-1:0] core_post_read_col_i,
    input  lane_mask_t                        core_post_read_dem_keep_i,
    output post_word_t [SLOTS-1:0]            post_core_read_word_o,

    // delta write-back in column lane order
    input  logic                               core_post_wb_valid_i,
    input  logic        [SLOTS-1:0]            core_post_wb_slot_valid_i,
    input  logic        [SLOTS-1:0][COL_W-1:0] core_post_wb_col_i,
    input  delta_word_t [SLOTS-1:0]            core_post_wb_delta_i,
    output logic                               post_core_wb_flip_o,

    // DEM word write-back, deltas of the permutation slot positions in DEM lane order
    input  logic       [PERM_SLOTS-1:0] core_post_dem_wb_slot_i,
    input  lane_mask_t                  core_post_dem_lanes_i,

    // confidence pass read, combinational
    input  logic       [COL_W-1:0] conf_post_col_i,
    output post_word_t             post_conf_word_o
);

  localparam int unsigned SUM_W = POST_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(POST_MAX);
  localparam logic signed [SUM_W-1:0] SUM_MIN = -SUM_MAX;
  localparam post_t POST_MIN = -post_t'(POST_MAX);
  localparam post_t POST_NEG_FULL = {1'b1, {(POST_W - 1) {1'b0}}};

  post_word_t  [  NB_MAX-1:0]            post_q;
  post_word_t                            dem_q;
  post_word_t                            dem_d;
  logic                                  dem_we;
  logic                                  dem_init_hit;
  logic                                  dem_commit_s4;
  post_word_t                            dem_word_s4;
  lane_mask_t                            dem_lane_flip_s4;
  logic                                  dem_flip_s4;
  post_word_t  [  NB_MAX-1:0]            post_d;
  logic        [  NB_MAX-1:0]            post_we;

  post_word_t                            init_word;
  logic        [  NB_MAX-1:0]            init_hit;

  logic        [  NB_MAX-1:0][SLOTS-1:0] wb_hit_s4;
  logic        [  NB_MAX-1:0]            wb_commit_s4;
  delta_word_t [  NB_MAX-1:0]            wb_delta_s4;
  post_word_t  [  NB_MAX-1:0]            wb_word_s4;
  logic        [  NB_MAX-1:0][Z_MAX-1:0] wb_lane_flip_s4;
  logic        [  NB_MAX-1:0]            wb_col_flip_s4;

  // Reads see the DEM word at DEM_COL and zero columns above it, up to a power of two, so no index passes
  // the end. The crossbar takes the DEM word with its carry mask applied, which is settled from flops
  // long before the column select.
  post_word_t  [2**COL_W-1:0]            post_padded;
  post_word_t  [2**COL_W-1:0]            read_padded;
  post_word_t                            dem_read;

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_dem_read
    assign dem_read[lane] = dem_q[lane] & {POST_W{core_post_read_dem_keep_i[lane]}};
  end

  assign post_padded = $bits(post_padded)'({dem_q, post_q});
  assign read_padded = $bits(read_padded)'({dem_read, post_q});

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read
    assign post_core_read_word_o[slot] = read_padded[core_post_read_col_i[slot]];
  end
  assign post_conf_word_o = post_padded[conf_post_col_i];

  // Clamp -128 on the way in, so the stored range holds even when a prior
  // reaches the port unclamped.
  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_init_lane
    assign init_word[lane] = (core_post_init_word_i[lane] == POST_NEG_FULL)
                           ? POST_MIN
                           : core_post_init_word_i[lane];
  end

  // write-back steering
  // The slots of one layer name distinct block-columns, so a column has at
  // most one hit and the deltas merge with an and-or, not a priority mux.
  for (genvar col = 0; col < NB_MAX; col++) begin : g_steer
    always_comb begin
      wb_delta_s4[col] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        wb_hit_s4[col][slot] = core_post_wb_valid_i
                             && core_post_wb_slot_valid_i[slot]
                             && (core_post_wb_col_i[slot] == COL_W'(col));
        wb_delta_s4[col] = wb_delta_s4[col]
                         | (core_post_wb_delta_i[slot] & {(Z_MAX * DELTA_W) {wb_hit_s4[col][slot]}});
      end
    end
  end

  // saturating add
  // Initialization wins per column. The core zeroes unused block-columns
  // through the init port while write-backs land on the others.
  for (genvar col = 0; col < NB_MAX; col++) begin : g_col
    assign init_hit[col] = core_post_init_valid_i && (core_post_init_col_i == COL_W'(col));
    assign wb_commit_s4[col] = |wb_hit_s4[col] && !init_hit[col];

    for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
      logic signed [SUM_W-1:0] sum;

      assign sum = SUM_W'(post_q[col][lane]) + SUM_W'(wb_delta_s4[col][lane]);

      assign wb_word_s4[col][lane] = (sum > SUM_MAX) ? post_t'(POST_MAX)
                                   : (sum < SUM_MIN) ? POST_MIN
                                   : post_t'(sum);

      assign wb_lane_flip_s4[col][lane] = post_q[col][lane][POST_W-1] ^ sum[SUM_W-1];
    end

    assign wb_col_flip_s4[col] = wb_commit_s4[col] && |wb_lane_flip_s4[col];

    assign post_we[col] = init_hit[col] || wb_commit_s4[col];
    assign post_d[col] = init_hit[col] ? init_word : wb_word_s4[col];
  end

  // DEM word
  // The two deltas and the posterior enter one three-input sum with a single saturation. Nine bits hold
  // the sum, and its sign against the stored sign gives the flip.
  assign dem_init_hit  = core_post_init_valid_i && (core_post_init_col_i == COL_W'(DEM_COL));
  assign dem_commit_s4 = core_post_wb_valid_i && |core_post_dem_wb_slot_i && !dem_init_hit;

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_dem_lane
    logic signed [SUM_W-1:0] sum;
    delta_t                  delta_first;
    delta_t                  delta_second;

    assign delta_first  = core_post_wb_delta_i[PERM_FIRST_SLOT][lane]
                        & {DELTA_W{core_post_dem_wb_slot_i[0]}};
    assign delta_second = core_post_wb_delta_i[PERM_FIRST_SLOT+1][lane]
                        & {DELTA_W{core_post_dem_wb_slot_i[1]}};
    assign sum = SUM_W'(dem_q[lane]) + SUM_W'(delta_first) + SUM_W'(delta_second);

    assign dem_word_s4[lane] = (sum > SUM_MAX) ? post_t'(POST_MAX)
                             : (sum < SUM_MIN) ? POST_MIN
                             : post_t'(sum);

    assign dem_lane_flip_s4[lane] = (dem_q[lane][POST_W-1] ^ sum[SUM_W-1]) & core_post_dem_lanes_i[lane];
  end

  assign dem_flip_s4 = dem_commit_s4 && |dem_lane_flip_s4;
  assign dem_we = dem_init_hit || dem_commit_s4;
  assign dem_d = dem_init_hit ? init_word : dem_word_s4;

  assign post_core_wb_flip_o = |wb_col_flip_s4 || dem_flip_s4;

  // posterior storage
  always_ff @(posedge clk_i) begin
    for (int col = 0; col < NB_MAX; col++) begin
      if (post_we[col]) begin
        post_q[col] <= post_d[col];
      end
    end
    if (dem_we) begin
      dem_q <= dem_d;
    end
  end

endmodule
