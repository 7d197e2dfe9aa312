module imb_core_init
  import imb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    // the decision fields of the job and its bank are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input core_job_t  control_init_job_i,
    input core_step_t control_init_step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_mask_t control_init_dem_lanes_i,

    // prior table and the flag words of the window
    output table_req_t                  core_store_llr_req_o,
    input  logic        [LLR_ROW_W-1:0] store_core_llr_rdata_i,
    input  flag_words_t                 core_init_flags_i,

    // posterior writes and the end of the initialization
    output post_init_t init_post_write_o,
    output core_init_t init_core_status_o
);

  logic                           init_req_active_q;
  logic            [   COL_W-1:0] init_req_col_q;
  logic                           init_req_last;
  logic                           init_req_nb_last;
  logic                           init_req_dem;
  logic                           dem_on;
  logic                           init_req_valid;
  logic                           init_wr_valid_q;
  logic                           init_wr_last_q;
  logic            [   COL_W-1:0] init_wr_col_q;
  post_word_t                     init_word;
  logic                           init_word_negative;
  logic                           init_negative_q;
  logic                           init_done;
  logic                           init_zero_window;
  logic                           fill_active_q;
  logic            [   COL_W-1:0] fill_col_q;
  logic                           fill_write;

  // erasures
  logic                           erasure_on;
  erasure_source_t                req_source;
  lane_mask_t                     req_counted;
  lane_mask_t                     req_lanes;
  lane_mask_t                     req_flags;
  lane_mask_t                     init_erased_q;
  lane_mask_t                     init_lanes_q;
  lane_mask_t                     init_keep;
  lane_mask_t                     init_counted_q;
  logic                           init_erased_seen_q;
  logic            [     Z_W-1:0] column_erased;
  logic            [     Z_W-1:0] column_erased_q;
  logic                           column_valid_q;
  logic            [ERASED_W-1:0] window_erased_q;
  post_t                          erasure_prior;

  // prior requests
  // With DEM columns the walk reads the DEM word after the last circulant block-column.
  assign dem_on = (control_init_job_i.cfg.dem.nx != '0);
  assign init_req_valid = control_init_step_i.init && init_req_active_q;
  assign init_req_dem = (init_req_col_q == COL_W'(DEM_COL));
  assign init_req_nb_last = (NB_W'(init_req_col_q) + 1'b1 >= control_init_job_i.cfg.geometry.nb);
  assign init_req_last = dem_on ? init_req_dem : init_req_nb_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_req_active_q <= 1'b0;
      init_req_col_q <= '0;
    end else if (control_init_step_i.start) begin
      init_req_active_q <= 1'b1;
      init_req_col_q <= '0;
    end else if (init_req_valid) begin
      init_req_active_q <= !init_req_last;
      init_req_col_q <= init_req_nb_last ? COL_W'(DEM_COL) : init_req_col_q + 1'b1;
    end
  end

  always_comb begin
    core_store_llr_req_o = '0;
    core_store_llr_req_o.valid = init_req_valid;
    core_store_llr_req_o.bank = control_init_job_i.desc.bank;
    core_store_llr_req_o.col = init_req_col_q;
  end

  // erasure source of the requested block-column
  assign erasure_on = (control_init_job_i.cfg.erasure.flag_beats != '0);

  // The DEM word counts per lane through its own commit mask and takes every lane below NX.
  always_comb begin
    req_source  = '0;
    req_counted = '0;
    req_lanes   = control_init_job_i.lane_valid;
    for (int unsigned col = 0; col < NB_MAX; col++) begin
      if (init_req_col_q == COL_W'(col)) begin
        req_source  = control_init_job_i.cfg.erasure.source[col];
        req_counted = {Z_MAX{control_init_job_i.cfg.sliding.commit_mask[col]}};
      end
    end
    if (init_req_dem) begin
      req_source  = control_init_job_i.cfg.dem.source;
      req_counted = control_init_job_i.cfg.dem.commit_mask;
      req_lanes   = control_init_dem_lanes_i;
    end
    if (!control_init_job_i.desc.middle) begin
      req_counted = '1;
    end
  end

  always_comb begin
    req_flags = '0;
    for (int unsigned word = 0; word < FW_MAX; word++) begin
      if (req_source.word == FLAG_W'(word)) begin
        req_flags = core_init_flags_i[word];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_erased_q  <= '0;
      init_lanes_q   <= '0;
      init_counted_q <= '0;
    end else if (init_req_valid) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        init_erased_q[lane] <= erasure_on && req_source.enable && req_flags[lane] && req_lanes[lane];
      end
      init_lanes_q   <= req_lanes;
      init_counted_q <= req_counted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_wr_valid_q <= 1'b0;
      init_wr_last_q  <= 1'b0;
      init_wr_col_q   <= '0;
    end else begin
      init_wr_valid_q <= init_req_valid;
      init_wr_last_q  <= init_req_valid && init_req_last;
      if (init_req_valid) begin
        init_wr_col_q <= init_req_col_q;
      end
    end
  end

  // The erased mask is registered with the request, so the table data meets a
  // single and-or level. Inactive lanes are zero, -128 is clamped in the posterior unit.
  assign erasure_prior = post_t'(control_init_job_i.cfg.erasure.prior);
  assign init_keep = init_lanes_q & ~init_erased_q;

  always_comb begin
    init_word_negative = 1'b0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      init_word[lane] = (post_t'(store_core_llr_rdata_i[lane*LLR_W+:LLR_W]) & {POST_W{init_keep[lane]}})
                      | (erasure_prior & {POST_W{init_erased_q[lane]}});
      init_word_negative = init_word_negative | init_word[lane][POST_W-1];
    end
  end

  // any erased lane keeps the window from iteration zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_erased_seen_q <= 1'b0;
    end else if (control_init_step_i.start) begin
      init_erased_seen_q <= 1'b0;
    end else if (init_wr_valid_q) begin
      init_erased_seen_q <= init_erased_seen_q | (|init_erased_q);
    end
  end

  // erased-column count of the window
  always_comb begin
    column_erased = '0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      column_erased = column_erased + Z_W'(init_erased_q[lane] && init_counted_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_valid_q <= 1'b0;
    end else begin
      column_valid_q <= init_wr_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_erased_q <= '0;
    end else if (init_wr_valid_q) begin
      column_erased_q <= column_erased;
    end
  end

  // The sum lags the last prior write by two cycles. Only a window with an erased
  // lane has a non-zero sum, and such a window always runs iteration 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_erased_q <= '0;
    end else if (control_init_step_i.start) begin
      window_erased_q <= '0;
    end else if (column_valid_q) begin
      window_erased_q <= window_erased_q + ERASED_W'(column_erased_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_negative_q <= 1'b0;
    end else if (control_init_step_i.start) begin
      init_negative_q <= 1'b0;
    end else if (init_wr_valid_q) begin
      init_negative_q <= init_negative_q | init_word_negative;
    end
  end

  assign init_done = control_init_step_i.init && init_wr_valid_q && init_wr_last_q;
  assign init_zero_window = control_init_job_i.desc.zero_syndrome && !init_negative_q && !init_word_negative
                          && !init_erased_seen_q && !(|init_erased_q);

  always_comb begin
    init_core_status_o.done = init_done;
    init_core_status_o.zero_window = init_zero_window;
    init_core_status_o.erased = window_erased_q;
  end

  // Block-columns at or above NB are zeroed through the init port while the
  // iterations run. No slot of the code names them, and no write-back can meet them.
  assign fill_write = fill_active_q && !control_init_step_i.init;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_col_q <= '0;
    end else if (control_init_step_i.start) begin
      fill_active_q <= 1'b0;
    end else if (init_done) begin
      fill_active_q <= (control_init_job_i.cfg.geometry.nb < NB_W'(NB_MAX));
      fill_col_q <= COL_W'(control_init_job_i.cfg.geometry.nb);
    end else if (fill_write) begin
      fill_active_q <= (fill_col_q != COL_W'(NB_MAX - 1));
      fill_col_q <= fill_col_q + 1'b1;
    end
  end

  always_comb begin
    init_post_write_o.valid = init_wr_valid_q || fill_write;
    init_post_write_o.col   = init_wr_valid_q ? init_wr_col_q : fill_col_q;
    init_post_write_o.word  = init_wr_valid_q ? init_word : '0;
  end

endmodule
