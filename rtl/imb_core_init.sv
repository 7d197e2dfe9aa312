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

    // prior table
    output table_req_t                 core_store_llr_req_o,
    input  logic       [LLR_ROW_W-1:0] store_core_llr_rdata_i,

    // posterior writes and the end of the initialization
    output post_init_t init_post_write_o,
    output core_init_t init_core_status_o
);

  logic                   init_req_active_q;
  logic       [COL_W-1:0] init_req_col_q;
  logic                   init_req_last;
  logic                   init_req_valid;
  logic                   init_wr_valid_q;
  logic                   init_wr_last_q;
  logic       [COL_W-1:0] init_wr_col_q;
  post_word_t             init_word;
  logic                   init_word_negative;
  logic                   init_negative_q;
  logic                   init_done;
  logic                   init_zero_window;
  logic                   fill_active_q;
  logic       [COL_W-1:0] fill_col_q;
  logic                   fill_write;

  // prior requests
  assign init_req_valid = control_init_step_i.init && init_req_active_q;
  assign init_req_last  = (NB_W'(init_req_col_q) + 1'b1 >= control_init_job_i.cfg.geometry.nb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_req_active_q <= 1'b0;
      init_req_col_q <= '0;
    end else if (control_init_step_i.start) begin
      init_req_active_q <= 1'b1;
      init_req_col_q <= '0;
    end else if (init_req_valid) begin
      init_req_active_q <= !init_req_last;
      init_req_col_q <= init_req_col_q + 1'b1;
    end
  end

  always_comb begin
    core_store_llr_req_o = '0;
    core_store_llr_req_o.valid = init_req_valid;
    core_store_llr_req_o.bank = control_init_job_i.desc.bank;
    core_store_llr_req_o.col = init_req_col_q;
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

  // inactive lanes zero, -128 clamped in the posterior unit
  always_comb begin
    init_word_negative = 1'b0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      init_word[lane] = post_t'(store_core_llr_rdata_i[lane*LLR_W+:LLR_W]);
      if (!control_init_job_i.lane_valid[lane]) begin
        init_word[lane] = '0;
      end
      init_word_negative = init_word_negative | init_word[lane][POST_W-1];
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
  assign init_zero_window = control_init_job_i.desc.zero_syndrome && !init_negative_q && !init_word_negative;

  always_comb begin
    init_core_status_o.done = init_done;
    init_core_status_o.zero_window = init_zero_window;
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
