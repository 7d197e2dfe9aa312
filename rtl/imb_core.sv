module imb_core
  import imb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input bank_cfg_array_t store_cfg_i,

    // window hand-off
    input  job_desc_t                                     ingest_core_desc_i,
    input  logic                                          ingest_core_desc_valid_i,
    output logic                                          core_ingest_desc_ready_o,
    input  window_syndrome_t [ WINDOWS-1:0]               ingest_core_syndrome_i,
    output window_event_t                                 core_ingest_release_o,
    output carry_write_t                                  core_ingest_carry_o,
    output logic             [CYCLES_W-1:0]               core_ingest_remaining_o,
    input  logic             [   BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,

    // prior table
    output table_req_t                 core_store_llr_req_o,
    input  logic       [LLR_ROW_W-1:0] store_core_llr_rdata_i,

    // confidence pass
    output conf_start_t              core_conf_start_o,
    input  conf_result_t             conf_core_result_i,
    input  logic         [COL_W-1:0] conf_core_post_col_i,
    output post_word_t               core_conf_post_word_o,

    // ordered-statistics post-processor
    output osd_start_t                    core_osd_start_o,
    output logic                          core_osd_abort_o,
    output row_slots_t       [MB_MAX-1:0] core_osd_rows_o,
    output window_syndrome_t              core_osd_residual_o,
    output lane_mask_t                    core_osd_lane_valid_o,
    input  logic             [ COL_W-1:0] osd_core_post_col_i,
    input  osd_result_t                   osd_core_result_i,
    input  window_syndrome_t              osd_core_patch_i,
    input  osd_event_t                    osd_core_event_i,

    // result token
    input  logic        [WINDOWS-1:0] decision_core_expired_i,
    output core_token_t               core_decision_token_o,
    output logic                      core_decision_token_valid_o,
    input  logic                      decision_core_token_ready_i,
    output logic                      core_regfile_busy_o,
    output logic                      core_stats_window_o,
    output osd_event_t                core_stats_osd_o
);

  // cycles charged for a descriptor that is returned without decoding
  localparam logic [CYCLES_W-1:0] FAST_RETURN_CYCLES = CYCLES_W'(4);
  localparam int unsigned REMAINING_SUM_W = CYCLES_W + 1;

  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_INIT,
    CORE_DECODE,
    CORE_FINISH,
    CORE_DRAIN,
    CORE_TOKEN,
    CORE_OSD
  } core_state_e;

  // job context
  core_state_e                                    state_q;
  // Frame-error jobs and the decision fields of the bank never reach the
  // decoding path, so parts of these are held but not read.
  /* verilator lint_off UNUSEDSIGNAL */
  job_desc_t                                      job_q;
  bank_cfg_t                                      job_cfg_q;
  bank_cfg_t                                      desc_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_mask_t                                     job_lane_valid_q;
  logic        [         MB_MAX-1:0][ NB_MAX-1:0] desc_mask;
  logic        [         MB_MAX-1:0][ NB_MAX-1:0] job_mask_q;
  logic                                           job_expired;
  logic                                           job_active;
  logic                                           desc_accept;
  logic                                           desc_expired;
  logic                                           job_start;
  logic                                           job_abort;

  // initialization
  logic                                           init_req_active_q;
  logic        [          COL_W-1:0]              init_req_col_q;
  logic                                           init_req_last;
  logic                                           init_req_valid;
  logic                                           init_wr_valid_q;
  logic                                           init_wr_last_q;
  logic        [          COL_W-1:0]              init_wr_col_q;
  post_word_t                                     init_word;
  logic                                           init_word_negative;
  logic                                           init_negative_q;
  logic                                           init_done;
  logic                                           init_zero_window;
  logic                                           init_zero_decision;
  logic                                           fill_active_q;
  logic        [          COL_W-1:0]              fill_col_q;
  logic                                           fill_write;
  logic                                           post_init_valid;
  logic        [          COL_W-1:0]              post_init_col;
  post_word_t                                     post_init_word;

  // scheduler
  logic                                           core_sched_start;
  logic                                           core_sched_sweep;
  logic                                           core_sched_stop;
  logic                                           core_sched_carry;
  logic                                           sched_core_valid_s1;
  logic        [          ROW_W-1:0]              sched_core_layer_s1;
  logic        [         ITER_W-1:0]              sched_core_iter_s1;
  logic                                           sched_core_first_s1;
  logic                                           sched_core_last_s1;
  logic                                           sched_core_sweep_s1;
  logic                                           sched_core_carry_s1;
  row_slots_t                                     sched_core_row_s1;

  // carry
  logic        [         MB_MAX-1:0]              carry_sched_skip;
  logic        [         MB_MAX-1:0][  SLOTS-1:0] carry_sched_valid;
  lane_mask_t                                     conv_core_parity_s2;
  // the last carry write is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           carry_core_release;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           carry_core_pending;

  // stage 1
  logic                                           issue_valid_s1;
  logic        [          SLOTS-1:0][  COL_W-1:0] core_post_read_col_s1;
  logic        [          SLOTS-1:0][SHIFT_W-1:0] core_shift_amount_s1;
  lane_mask_t                                     syndrome_s1;
  lane_mask_t  [       2**ROW_W-1:0]              window_rows_s1;
  post_word_t  [          SLOTS-1:0]              post_core_read_word_s1;

  // stage 2
  logic                                           valid_s2_q;
  logic                                           carry_s2_q;
  logic        [          ROW_W-1:0]              layer_s2_q;
  logic        [         ITER_W-1:0]              iter_s2_q;
  logic                                           last_s2_q;
  logic                                           sweep_s2_q;
  row_slots_t                                     row_s2_q;
  logic        [          SLOTS-1:0]              slot_valid_s2;
  lane_mask_t                                     syndrome_s2_q;
  post_word_t  [          SLOTS-1:0]              shift_cn_word_s2;
  logic                                           core_cn_valid_s2;
  logic                                           core_cn_clear;

  // stage 3
  logic                                           valid_s3_q;
  logic        [         ITER_W-1:0]              iter_s3_q;
  logic                                           last_s3_q;
  logic                                           sweep_s3_q;
  row_slots_t                                     row_s3_q;
  logic        [            Z_W-1:0]              z_next;

  // stage 4
  logic                                           valid_s4_q;
  logic        [         ITER_W-1:0]              iter_s4_q;
  logic                                           last_s4_q;
  logic                                           sweep_s4_q;
  row_slots_t                                     row_s4_q;
  logic        [          SLOTS-1:0][  COL_W-1:0] core_post_wb_col_s4;
  logic        [          SLOTS-1:0][SHIFT_W-1:0] core_shift_amount_s4;
  logic        [          SLOTS-1:0][    Z_W-1:0] core_wrap_amount_s4_q;
  logic        [          SLOTS-1:0]              core_post_wb_slot_valid_s4;
  logic                                           cn_core_valid_s4;
  delta_word_t [          SLOTS-1:0]              cn_core_delta_s4;
  delta_word_t [          SLOTS-1:0]              shift_post_delta_s4;
  logic                                           core_post_wb_valid_s4;
  logic                                           post_core_wb_flip_s4;
  logic                                           pipe_busy;

  // verdicts
  logic                                           conv_core_verdict_valid;
  logic                                           conv_core_converged;
  logic                                           conv_core_sweep;
  logic        [         ITER_W-1:0]              conv_core_iter;
  logic                                           verdict_stop;
  logic                                           verdict_cap;
  logic                                           verdict_sweep;
  logic                                           squash_q;
  logic                                           wb_kill;

  // finish
  logic                                           sweep_pending_q;
  logic                                           conf_busy_q;
  logic                                           conf_done_q;
  logic        [         CONF_W-1:0]              conf_confidence_q;
  logic        [   CORRECTION_W-1:0]              conf_correction_q;
  logic                                           converged_q;
  logic        [         ITER_W-1:0]              iterations_q;
  logic                                           conf_start;
  conf_start_t                                    conf_start_q;
  logic                                           window_zero_q;
  logic                                           finish_ready;
  logic                                           window_end;

  // post-processor
  logic                                           osd_wanted;
  logic                                           osd_start;
  logic                                           osd_take;
  logic                                           osd_done;
  logic                                           osd_solved;
  logic        [     OSD_COST_W-1:0]              osd_cost;
  logic        [   CORRECTION_W-1:0]              osd_correction;
  lane_mask_t  [         MB_MAX-1:0]              osd_carry_patch;
  logic        [          COL_W-1:0]              core_post_conf_col;

  // attempt
  logic                                           attempt_core_converged;
  logic        [         ITER_W-1:0]              attempt_core_iterations;
  logic        [         CONF_W-1:0]              attempt_core_confidence;
  logic        [   CORRECTION_W-1:0]              attempt_core_correction;
  logic                                           attempt_core_osd;
  logic        [     OSD_COST_W-1:0]              attempt_core_osd_cost;

  // token
  core_token_t                                    token_q;
  logic                                           token_valid_q;
  logic                                           token_handshake;
  logic                                           token_load;
  core_token_t                                    token_d;
  logic                                           stats_window_q;

  // remaining time
  logic        [       CYCLES_W-1:0]              remaining_q;
  logic        [REMAINING_SUM_W-1:0]              remaining_sum;

  // a middle window has no deadline of its own
  assign job_expired = decision_core_expired_i[job_q.window] && !job_q.middle;
  assign job_active = (state_q == CORE_INIT) || (state_q == CORE_DECODE) || (state_q == CORE_FINISH)
                    || (state_q == CORE_OSD);
  assign job_abort = job_active && job_expired;

  assign core_ingest_desc_ready_o = (state_q == CORE_IDLE);
  assign desc_accept = ingest_core_desc_valid_i && core_ingest_desc_ready_o;
  assign desc_expired = decision_core_expired_i[ingest_core_desc_i.window] && !ingest_core_desc_i.middle;
  assign job_start = desc_accept && !ingest_core_desc_i.frame_error && !desc_expired;

  // block-column masks of the rows, held for the job
  assign desc_cfg = store_cfg_i[ingest_core_desc_i.bank];

  always_comb begin
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      desc_mask[r] = '0;
      for (int unsigned col = 0; col < NB_MAX; col++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (desc_cfg.rows[r][slot].valid && (desc_cfg.rows[r][slot].col == COL_W'(col))) begin
            desc_mask[r][col] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_mask_q <= '0;
    end else if (desc_accept) begin
      job_mask_q <= desc_mask;
    end
  end

  // The bank is bound to the job until its token is taken, so its
  // configuration is held here and the bank select stays off the pipeline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cfg_q <= '0;
    end else if (desc_accept) begin
      job_cfg_q <= desc_cfg;
    end
  end

  // job state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CORE_IDLE;
    end else begin
      unique case (state_q)
        CORE_IDLE: begin
          if (desc_accept) begin
            state_q <= job_start ? CORE_INIT : CORE_TOKEN;
          end
        end
        CORE_INIT: begin
          if (job_expired) begin
            state_q <= CORE_DRAIN;
          end else if (init_done) begin
            state_q <= init_zero_decision ? CORE_TOKEN : (init_zero_window ? CORE_FINISH : CORE_DECODE);
          end
        end
        CORE_DECODE: begin
          if (job_expired) begin
            state_q <= CORE_DRAIN;
          end else if (verdict_stop || verdict_cap) begin
            state_q <= CORE_FINISH;
          end
        end
        CORE_FINISH: begin
          if (job_expired) begin
            state_q <= CORE_DRAIN;
          end else if (osd_start) begin
            state_q <= CORE_OSD;
          end else if (finish_ready) begin
            state_q <= job_q.middle ? CORE_IDLE : CORE_TOKEN;
          end
        end
        CORE_OSD: begin
          if (osd_take) begin
            state_q <= job_q.middle ? CORE_FINISH : CORE_TOKEN;
          end else if (job_expired) begin
            state_q <= CORE_DRAIN;
          end
        end
        CORE_DRAIN: begin
          if (!pipe_busy) begin
            state_q <= CORE_TOKEN;
          end
        end
        CORE_TOKEN: begin
          if (token_handshake) begin
            state_q <= CORE_IDLE;
          end
        end
        default: begin
          state_q <= CORE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (desc_accept) begin
      job_q <= ingest_core_desc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_lane_valid_q <= '0;
    end else if (desc_accept) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        job_lane_valid_q[lane] <= (Z_W'(lane) < desc_cfg.geometry.z);
      end
    end
  end

  // prior requests
  assign init_req_valid = (state_q == CORE_INIT) && init_req_active_q;
  assign init_req_last  = (NB_W'(init_req_col_q) + 1'b1 >= job_cfg_q.geometry.nb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_req_active_q <= 1'b0;
      init_req_col_q <= '0;
    end else if (job_start) begin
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
    core_store_llr_req_o.bank = job_q.bank;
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
      if (!job_lane_valid_q[lane]) begin
        init_word[lane] = '0;
      end
      init_word_negative = init_word_negative | init_word[lane][POST_W-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_negative_q <= 1'b0;
    end else if (job_start) begin
      init_negative_q <= 1'b0;
    end else if (init_wr_valid_q) begin
      init_negative_q <= init_negative_q | init_word_negative;
    end
  end

  assign init_done = (state_q == CORE_INIT) && init_wr_valid_q && init_wr_last_q;
  assign init_zero_window = job_q.zero_syndrome && !init_negative_q && !init_word_negative;
  assign init_zero_decision = init_zero_window && !job_q.middle;

  // Block-columns at or above NB are zeroed through the init port while the
  // iterations run. No slot of the code names them, and no write-back can meet them.
  assign fill_write = fill_active_q && (state_q != CORE_INIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_col_q <= '0;
    end else if (job_start) begin
      fill_active_q <= 1'b0;
    end else if (init_done) begin
      fill_active_q <= (job_cfg_q.geometry.nb < NB_W'(NB_MAX));
      fill_col_q <= COL_W'(job_cfg_q.geometry.nb);
    end else if (fill_write) begin
      fill_active_q <= (fill_col_q != COL_W'(NB_MAX - 1));
      fill_col_q <= fill_col_q + 1'b1;
    end
  end

  assign post_init_valid = init_wr_valid_q || fill_write;
  assign post_init_col = init_wr_valid_q ? init_wr_col_q : fill_col_q;
  assign post_init_word = init_wr_valid_q ? init_word : '0;

  // layer scheduler
  assign core_sched_start = init_done && !init_zero_window && !job_expired;
  assign core_sched_sweep = verdict_cap;
  assign core_sched_stop = squash_q || verdict_stop || job_abort;

  // A middle window carries once its posteriors are final. After the cap the
  // scheduler holds the carry back until its check-only sweep is issued. With
  // the post-processor enabled the carry waits for the sweep verdict instead,
  // and for an unconverged window until the post-processor has ended.
  assign core_sched_carry = job_q.middle
                          && (verdict_stop || (init_done && init_zero_window)
                              || (verdict_cap && !job_cfg_q.osd.enable)
                              || (verdict_sweep && conv_core_converged && job_cfg_q.osd.enable)
                              || osd_take);

  imb_scheduler u_scheduler (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .core_sched_start_i      (core_sched_start),
      .core_sched_sweep_i      (core_sched_sweep),
      .core_sched_stop_i       (core_sched_stop),
      .core_sched_carry_i      (core_sched_carry),
      .core_sched_mb_i         (job_cfg_q.geometry.mb),
      .core_sched_cap_i        (job_cfg_q.iter_cap),
      .core_sched_mask_i       (job_mask_q),
      .core_sched_rows_i       (job_cfg_q.rows),
      .core_sched_carry_skip_i (carry_sched_skip),
      .core_sched_carry_valid_i(carry_sched_valid),
      .sched_core_valid_s1_o   (sched_core_valid_s1),
      .sched_core_layer_s1_o   (sched_core_layer_s1),
      .sched_core_iter_s1_o    (sched_core_iter_s1),
      .sched_core_first_s1_o   (sched_core_first_s1),
      .sched_core_last_s1_o    (sched_core_last_s1),
      .sched_core_sweep_s1_o   (sched_core_sweep_s1),
      .sched_core_carry_s1_o   (sched_core_carry_s1),
      .sched_core_row_s1_o     (sched_core_row_s1)
  );

  // carry sweep and the commit-masked rows of the job
  imb_core_carry u_carry (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_carry_load_i           (desc_accept),
      .core_carry_rows_i           (desc_cfg.rows),
      .core_carry_commit_rounds_i  (desc_cfg.sliding.commit_rounds),
      .core_carry_beats_per_round_i(desc_cfg.geometry.beats_per_round),
      .core_carry_commit_mask_i    (desc_cfg.sliding.commit_mask),
      .carry_sched_skip_o          (carry_sched_skip),
      .carry_sched_valid_o         (carry_sched_valid),
      .core_carry_start_i          (core_sched_carry),
      .core_carry_window_i         (job_q.window),
      .core_carry_valid_s2_i       (carry_s2_q),
      .core_carry_last_s2_i        (last_s2_q),
      .core_carry_row_s2_i         (layer_s2_q),
      .core_carry_lane_valid_i     (job_lane_valid_q),
      .conv_carry_parity_s2_i      (conv_core_parity_s2),
      .osd_carry_patch_i           (osd_carry_patch),
      .carry_ingest_write_o        (core_ingest_carry_o),
      .carry_core_release_o        (carry_core_release),
      .carry_core_pending_o        (carry_core_pending)
  );

  // stage 1, slot row from the issue register
  // padded to a power of two, so a layer index never reads past the window
  assign window_rows_s1 = $bits(window_rows_s1)'(ingest_core_syndrome_i[job_q.window]);
  assign syndrome_s1 = window_rows_s1[sched_core_layer_s1];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_s1
    assign core_post_read_col_s1[slot] = sched_core_row_s1[slot].col;
    assign core_shift_amount_s1[slot]  = sched_core_row_s1[slot].shift;
  end

  // Carry issues leave the pipeline at stage 2, so they never reach the check
  // nodes, the write-back or the verdict.
  assign issue_valid_s1 = sched_core_valid_s1 && !sched_core_carry_s1;

  // stage 2 tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
      carry_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= issue_valid_s1;
      carry_s2_q <= sched_core_valid_s1 && sched_core_carry_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_s2_q <= '0;
      iter_s2_q <= '0;
      last_s2_q <= 1'b0;
      sweep_s2_q <= 1'b0;
      row_s2_q <= '0;
      syndrome_s2_q <= '0;
    end else if (sched_core_valid_s1) begin
      layer_s2_q <= sched_core_layer_s1;
      iter_s2_q <= sched_core_iter_s1;
      last_s2_q <= sched_core_last_s1;
      sweep_s2_q <= sched_core_sweep_s1;
      row_s2_q <= sched_core_row_s1;
      syndrome_s2_q <= syndrome_s1;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_s2
    assign slot_valid_s2[slot] = row_s2_q[slot].valid;
  end

  // The check-only sweep reads and checks but never enters the check nodes.
  assign core_cn_valid_s2 = valid_s2_q && !sweep_s2_q;
  assign core_cn_clear = job_start;

  // stage 3 tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_s3_q  <= '0;
      last_s3_q  <= 1'b0;
      sweep_s3_q <= 1'b0;
      row_s3_q   <= '0;
    end else if (valid_s2_q) begin
      iter_s3_q  <= iter_s2_q;
      last_s3_q  <= last_s2_q;
      sweep_s3_q <= sweep_s2_q;
      row_s3_q   <= row_s2_q;
    end
  end

  // stage 4 tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4_q <= 1'b0;
    end else begin
      valid_s4_q <= valid_s3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_s4_q  <= '0;
      last_s4_q  <= 1'b0;
      sweep_s4_q <= 1'b0;
      row_s4_q   <= '0;
    end else if (valid_s3_q) begin
      iter_s4_q  <= iter_s3_q;
      last_s4_q  <= last_s3_q;
      sweep_s4_q <= sweep_s3_q;
      row_s4_q   <= row_s3_q;
    end
  end

  assign pipe_busy = sched_core_valid_s1 || valid_s2_q || carry_s2_q || valid_s3_q || valid_s4_q;

  // stage 4 write-back steering
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_s4
    assign core_post_wb_col_s4[slot] = row_s4_q[slot].col;
    assign core_shift_amount_s4[slot] = row_s4_q[slot].shift;
    assign core_post_wb_slot_valid_s4[slot] = row_s4_q[slot].valid;
  end

  // The inverse shifts need z - shift for the row in stage 4. It is formed a
  // cycle early from the next z and the next stage 4 row, so it equals z - shift
  // in every cycle and the subtraction stays off the write-back path.
  assign z_next = desc_accept ? desc_cfg.geometry.z : job_cfg_q.geometry.z;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_wrap_amount_s4_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        core_wrap_amount_s4_q[slot] <= z_next
            - Z_W'(valid_s3_q ? row_s3_q[slot].shift : row_s4_q[slot].shift);
      end
    end
  end

  // The verdict on iteration k is visible one cycle after its last write-back,
  // which is the first write-back cycle of iteration k+1. It gates that cycle directly.
  assign wb_kill = squash_q || verdict_stop || (state_q == CORE_DRAIN);
  assign core_post_wb_valid_s4 = valid_s4_q && cn_core_valid_s4 && !sweep_s4_q && !wb_kill;

  // the post-processor reads the posteriors through the confidence port
  assign core_post_conf_col = (state_q == CORE_OSD) ? osd_core_post_col_i : conf_core_post_col_i;

  // datapath
  imb_posterior u_posterior (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_post_init_valid_i   (post_init_valid),
      .core_post_init_col_i     (post_init_col),
      .core_post_init_word_i    (post_init_word),
      .core_post_read_col_i     (core_post_read_col_s1),
      .post_core_read_word_o    (post_core_read_word_s1),
      .core_post_wb_valid_i     (core_post_wb_valid_s4),
      .core_post_wb_slot_valid_i(core_post_wb_slot_valid_s4),
      .core_post_wb_col_i       (core_post_wb_col_s4),
      .core_post_wb_delta_i     (shift_post_delta_s4),
      .post_core_wb_flip_o      (post_core_wb_flip_s4),
      .conf_post_col_i          (core_post_conf_col),
      .post_conf_word_o         (core_conf_post_word_o)
  );

  imb_shifter_net #(
      .CONTROLS_GIVEN(1'b1)
  ) u_shifter_net (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .z_i             (job_cfg_q.geometry.z),
      .fwd_valid_s1_i  (sched_core_valid_s1),
      .fwd_word_s1_i   (post_core_read_word_s1),
      .fwd_shift_s1_i  (core_shift_amount_s1),
      .fwd_word_s2_o   (shift_cn_word_s2),
      .inv_delta_s4_i  (cn_core_delta_s4),
      .inv_shift_s4_i  (core_shift_amount_s4),
      .inv_wrap_s4_i   (core_wrap_amount_s4_q),
      .inv_lane_valid_i(job_lane_valid_q),
      .inv_delta_s4_o  (shift_post_delta_s4)
  );

  imb_cn_array u_cn_array (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .norm_i                 (job_cfg_q.norm),
      .core_cn_clear_i        (core_cn_clear),
      .core_cn_valid_s2_i     (core_cn_valid_s2),
      .core_cn_layer_s2_i     (layer_s2_q),
      .core_cn_slot_valid_s2_i(slot_valid_s2),
      .core_cn_lane_valid_s2_i(job_lane_valid_q),
      .core_cn_syndrome_s2_i  (syndrome_s2_q),
      .shift_cn_word_s2_i     (shift_cn_word_s2),
      .cn_core_valid_s4_o     (cn_core_valid_s4),
      .cn_core_delta_s4_o     (cn_core_delta_s4)
  );

  imb_convergence u_convergence (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_conv_clear_i        (job_start),
      .core_conv_valid_s1_i     (issue_valid_s1),
      .core_conv_first_s1_i     (sched_core_first_s1),
      .core_conv_parity_s1_i    (sched_core_iter_s1[0]),
      .core_conv_valid_s2_i     (valid_s2_q),
      .core_conv_parity_s2_i    (iter_s2_q[0]),
      .core_conv_slot_valid_s2_i(slot_valid_s2),
      .core_conv_lane_valid_s2_i(job_lane_valid_q),
      .core_conv_syndrome_s2_i  (syndrome_s2_q),
      .shift_conv_word_s2_i     (shift_cn_word_s2),
      .conv_core_parity_s2_o    (conv_core_parity_s2),
      .post_conv_flip_s4_i      (post_core_wb_flip_s4),
      .core_conv_valid_s4_i     (valid_s4_q),
      .core_conv_last_s4_i      (last_s4_q),
      .core_conv_sweep_s4_i     (sweep_s4_q),
      .core_conv_iter_s4_i      (iter_s4_q),
      .conv_core_verdict_valid_o(conv_core_verdict_valid),
      .conv_core_converged_o    (conv_core_converged),
      .conv_core_sweep_o        (conv_core_sweep),
      .conv_core_iter_o         (conv_core_iter)
  );

  // verdicts
  assign verdict_stop = (state_q == CORE_DECODE) && conv_core_verdict_valid && !conv_core_sweep && conv_core_converged;
  assign verdict_cap = (state_q == CORE_DECODE) && conv_core_verdict_valid && !conv_core_sweep
                       && !conv_core_converged && (conv_core_iter >= job_cfg_q.iter_cap);
  assign verdict_sweep = (state_q == CORE_FINISH) && conv_core_verdict_valid && conv_core_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q <= 1'b0;
    end else if (job_start) begin
      squash_q <= 1'b0;
    end else if (verdict_stop || job_abort) begin
      squash_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      converged_q <= 1'b0;
      iterations_q <= '0;
      sweep_pending_q <= 1'b0;
    end else if (job_start) begin
      converged_q <= 1'b0;
      iterations_q <= '0;
      sweep_pending_q <= 1'b0;
    end else if (verdict_stop || verdict_cap) begin
      converged_q <= verdict_stop;
      iterations_q <= conv_core_iter;
      sweep_pending_q <= verdict_cap;
    end else if (verdict_sweep) begin
      converged_q <= conv_core_converged;
      sweep_pending_q <= 1'b0;
    end
  end

  // confidence pass
  assign conf_start = verdict_stop || verdict_cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_start_q <= '0;
    end else begin
      conf_start_q.valid <= conf_start;
      if (conf_start) begin
        conf_start_q.bank <= job_q.bank;
        conf_start_q.nb <= job_cfg_q.geometry.nb;
        conf_start_q.z <= job_cfg_q.geometry.z;
        conf_start_q.logicals <= job_cfg_q.logicals;
        conf_start_q.col_mask <= job_q.middle ? job_cfg_q.sliding.commit_mask : '1;
      end
    end
  end

  assign core_conf_start_o = conf_start_q;

  // A pass abandoned by a timeout can still deliver its result later. Only a
  // result that arrives in the finish state is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_busy_q <= 1'b0;
    end else if (conf_start) begin
      conf_busy_q <= 1'b1;
    end else if (conf_core_result_i.valid) begin
      conf_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_done_q <= 1'b0;
      conf_confidence_q <= '0;
      conf_correction_q <= '0;
    end else if (job_start) begin
      conf_done_q <= 1'b0;
    end else if ((state_q == CORE_FINISH) && conf_busy_q && conf_core_result_i.valid) begin
      conf_done_q <= 1'b1;
      conf_confidence_q <= conf_core_result_i.confidence;
      conf_correction_q <= conf_core_result_i.correction;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_zero_q <= 1'b0;
    end else if (job_start) begin
      window_zero_q <= 1'b0;
    end else if (init_done && init_zero_window) begin
      window_zero_q <= 1'b1;
    end
  end

  // post-processor pass of an unconverged frame
  assign osd_wanted = job_cfg_q.osd.enable && !converged_q && !window_zero_q && !osd_done;
  assign osd_start = (state_q == CORE_FINISH) && conf_done_q && !sweep_pending_q && osd_wanted && !job_expired;

  // As in decoding, only a token presented by the expiry cycle is a normal
  // result, so a result that arrives in that cycle is dropped.
  assign osd_take = (state_q == CORE_OSD) && osd_core_result_i.valid && !job_expired;
  assign core_osd_abort_o = (state_q == CORE_OSD) && job_expired;

  always_comb begin
    core_osd_start_o = '0;
    core_osd_start_o.valid = osd_start;
    core_osd_start_o.bank = job_q.bank;
    core_osd_start_o.mb = job_cfg_q.geometry.mb;
    core_osd_start_o.nb = job_cfg_q.geometry.nb;
    core_osd_start_o.z = job_cfg_q.geometry.z;
    core_osd_start_o.k = job_cfg_q.osd.k;
    core_osd_start_o.order = job_cfg_q.osd.order;
    core_osd_start_o.col_mask = job_q.middle ? job_cfg_q.sliding.commit_mask : '1;
  end

  assign core_osd_rows_o = job_cfg_q.rows;
  assign core_osd_lane_valid_o = job_lane_valid_q;

  imb_core_osd u_core_osd (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_osd_clear_i         (job_start),
      .core_osd_sweep_row_s2_i  (layer_s2_q),
      .core_osd_sweep_valid_s2_i(valid_s2_q && sweep_s2_q),
      .core_osd_lane_valid_i    (job_lane_valid_q),
      .conv_osd_parity_s2_i     (conv_core_parity_s2),
      .osd_core_residual_o      (core_osd_residual_o),
      .core_osd_active_i        ((state_q == CORE_OSD) && !job_expired),
      .core_osd_logicals_i      (job_cfg_q.logicals),
      .osd_core_result_i        (osd_core_result_i),
      .osd_core_patch_i         (osd_core_patch_i),
      .osd_core_done_o          (osd_done),
      .osd_core_solved_o        (osd_solved),
      .osd_core_cost_o          (osd_cost),
      .osd_core_correction_o    (osd_correction),
      .osd_carry_patch_o        (osd_carry_patch)
  );

  // Passes that end with a result count in their result cycle. A pass
  // abandoned by an expiry, also in that cycle, never counts.
  assign core_stats_osd_o = osd_take ? osd_core_event_i : '0;

  // A middle window ends when its carry is written and its confidence result
  // is in. It leaves no token and folds into the attempt.
  assign finish_ready = (conf_done_q || window_zero_q) && !sweep_pending_q && !carry_core_pending && !osd_wanted;
  assign window_end = (state_q == CORE_FINISH) && finish_ready && job_q.middle;

  imb_core_attempt u_attempt (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_attempt_clear_i     (token_load),
      .core_attempt_fold_i      (window_end),
      .core_attempt_zero_i      ((state_q == CORE_INIT) || window_zero_q),
      .core_attempt_converged_i (converged_q),
      .core_attempt_iterations_i(iterations_q),
      .core_attempt_confidence_i(conf_confidence_q),
      .core_attempt_correction_i(conf_correction_q ^ osd_correction),
      .core_attempt_solved_i    (osd_solved),
      .core_attempt_cost_i      (osd_cost),
      .attempt_core_converged_o (attempt_core_converged),
      .attempt_core_iterations_o(attempt_core_iterations),
      .attempt_core_confidence_o(attempt_core_confidence),
      .attempt_core_correction_o(attempt_core_correction),
      .attempt_core_osd_o       (attempt_core_osd),
      .attempt_core_osd_cost_o  (attempt_core_osd_cost)
  );

  // result token
  always_comb begin
    token_d = '0;
    token_d.tag = job_q.tag;
    token_d.outcome = job_q.outcome;
    token_d.bank = job_q.bank;
    token_d.window = job_q.window;
    token_d.status = STATUS_DECODED;
    token_load = 1'b0;
    unique case (state_q)
      CORE_IDLE: begin
        token_d.tag = ingest_core_desc_i.tag;
        token_d.outcome = ingest_core_desc_i.outcome;
        token_d.bank = ingest_core_desc_i.bank;
        token_d.window = ingest_core_desc_i.window;
        token_d.status = ingest_core_desc_i.frame_error ? STATUS_FRAME_ERROR : STATUS_TIMEOUT;
        token_load = desc_accept && !job_start;
      end
      CORE_INIT: begin
        token_d.converged = attempt_core_converged;
        token_d.iterations = attempt_core_iterations;
        token_d.confidence = attempt_core_confidence;
        token_d.correction = attempt_core_correction;
        token_d.osd = attempt_core_osd;
        token_d.osd_cost = attempt_core_osd_cost;
        token_load = init_done && init_zero_decision && !job_expired;
      end
      CORE_FINISH: begin
        token_d.converged = attempt_core_converged;
        token_d.iterations = attempt_core_iterations;
        token_d.confidence = attempt_core_confidence;
        token_d.correction = attempt_core_correction;
        token_d.osd = attempt_core_osd;
        token_d.osd_cost = attempt_core_osd_cost;
        token_load = finish_ready && !job_expired && !job_q.middle;
      end
      CORE_OSD: begin
        token_d.converged = attempt_core_converged;
        token_d.iterations = attempt_core_iterations;
        token_d.confidence = attempt_core_confidence;
        token_d.correction = attempt_core_correction;
        token_d.osd = attempt_core_osd;
        token_d.osd_cost = attempt_core_osd_cost;
        token_load = osd_take && !job_q.middle;
      end
      CORE_DRAIN: begin
        token_d.status = STATUS_TIMEOUT;
        token_load = !pipe_busy;
      end
      default: begin
        token_load = 1'b0;
      end
    endcase
  end

  assign token_handshake = token_valid_q && decision_core_token_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else if (token_load) begin
      token_valid_q <= 1'b1;
    end else if (token_handshake) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
    end else if (token_load) begin
      token_q <= token_d;
    end
  end

  assign core_decision_token_o = token_q;
  assign core_decision_token_valid_o = token_valid_q;

  // A middle window hands its buffer back when it ends, never with a token.
  // Releasing it at the last carry write would let a new job take the buffer,
  // and time out, while the confidence pass of the middle window still runs.
  always_comb begin
    core_ingest_release_o = '0;
    core_ingest_release_o.valid = token_handshake || window_end;
    core_ingest_release_o.window = window_end ? job_q.window : token_q.window;
  end

  // Remaining time counts down from the job bound and holds while the token
  // waits, because the deadline counters hold for the same backpressure.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (desc_accept) begin
      remaining_q <= job_start ? store_job_cycles_i[ingest_core_desc_i.bank] : FAST_RETURN_CYCLES;
    end else if (token_handshake || window_end) begin
      remaining_q <= '0;
    end else if (!token_valid_q && (remaining_q > CYCLES_W'(1))) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  assign remaining_sum = REMAINING_SUM_W'(remaining_q)
                       + (ingest_core_desc_valid_i ? REMAINING_SUM_W'(store_job_cycles_i[ingest_core_desc_i.bank])
                                                   : '0);
  assign core_ingest_remaining_o = remaining_sum[CYCLES_W] ? '1 : remaining_sum[CYCLES_W-1:0];

  assign core_regfile_busy_o = (state_q != CORE_IDLE) || ingest_core_desc_valid_i;

  // every window decoded to its end, frame errors and timeouts excluded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_window_q <= 1'b0;
    end else begin
      stats_window_q <= window_end || (token_load && (token_d.status == STATUS_DECODED));
    end
  end

  assign core_stats_window_o = stats_window_q;

endmodule
