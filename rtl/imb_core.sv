module imb_core
  import imb_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input bank_cfg_array_t  store_cfg_i,
    input bank_perm_array_t store_perm_i,

    // window hand-off
    input  job_desc_t                                     ingest_core_desc_i,
    input  logic                                          ingest_core_desc_valid_i,
    output logic                                          core_ingest_desc_ready_o,
    input  window_syndrome_t [ WINDOWS-1:0]               ingest_core_syndrome_i,
    output window_event_t                                 core_ingest_release_o,
    output carry_write_t                                  core_ingest_carry_o,
    output logic             [CYCLES_W-1:0]               core_ingest_remaining_o,
    input  logic             [   BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,

    // prior table and flag words
    output table_req_t                  core_store_llr_req_o,
    input  logic        [LLR_ROW_W-1:0] store_core_llr_rdata_i,
    input  flag_words_t [  WINDOWS-1:0] ingest_core_flags_i,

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
    output lane_mask_t                    core_osd_dem_active_o,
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

  localparam int unsigned MASK_W = NB_MAX + 1;

  typedef logic [PERM_SETTING_W-1:0] perm_setting_t;

  // job context
  core_job_t                                           control_core_job;
  bank_cfg_t                                           desc_cfg;
  core_step_t                                          control_core_step;
  bank_cfg_t                                           desc_bank_cfg;
  logic             [      MB_MAX-1:0][    MASK_W-1:0] desc_mask;
  logic             [      MB_MAX-1:0][    MASK_W-1:0] job_mask_q;
  logic             [      MB_MAX-1:0][PERM_SLOTS-1:0] desc_perm;
  logic             [      MB_MAX-1:0][PERM_SLOTS-1:0] job_perm_q;
  lane_mask_t                                          control_core_dem_lanes;
  bank_perm_t                                          job_bank_perm;

  // initialization
  core_init_t                                          init_core_status;
  post_init_t                                          init_post_write;

  // scheduler
  logic                                                core_sched_start;
  logic                                                core_sched_sweep;
  logic                                                core_sched_stop;
  logic                                                core_sched_carry;
  logic                                                sched_core_valid_s1;
  logic             [       ROW_W-1:0]                 sched_core_layer_s1;
  logic             [      ITER_W-1:0]                 sched_core_iter_s1;
  logic                                                sched_core_first_s1;
  logic                                                sched_core_last_s1;
  logic                                                sched_core_sweep_s1;
  logic                                                sched_core_carry_s1;
  row_slots_t                                          sched_core_row_s1;

  // carry
  logic             [      MB_MAX-1:0]                 carry_sched_skip;
  logic             [      MB_MAX-1:0][     SLOTS-1:0] carry_sched_valid;
  lane_mask_t                                          conv_core_parity_s2;
  // the last carry write is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                carry_core_release;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                carry_core_pending;

  // stage 1
  logic                                                issue_valid_s1;
  logic             [       SLOTS-1:0][     COL_W-1:0] core_post_read_col_s1;
  logic             [       SLOTS-1:0][   SHIFT_W-1:0] core_shift_amount_s1;
  lane_mask_t                                          syndrome_s1;
  lane_mask_t       [    2**ROW_W-1:0]                 window_rows_s1;
  post_word_t       [       SLOTS-1:0]                 post_core_read_word_s1;
  lane_mask_t                                          dem_keep_s1;
  logic             [  PERM_SLOTS-1:0]                 perm_s1;
  perm_setting_t    [  PERM_SLOTS-1:0]                 perm_setting_s1;
  lane_mask_t       [  PERM_SLOTS-1:0]                 perm_active_s1;

  // stage 2
  logic                                                valid_s2_q;
  logic                                                carry_s2_q;
  logic             [       ROW_W-1:0]                 layer_s2_q;
  logic             [      ITER_W-1:0]                 iter_s2_q;
  logic                                                last_s2_q;
  logic                                                sweep_s2_q;
  row_slots_t                                          row_s2_q;
  logic             [       SLOTS-1:0]                 slot_valid_s2;
  lane_mask_t                                          syndrome_s2_q;
  logic             [  PERM_SLOTS-1:0]                 perm_s2_q;
  lane_mask_t       [  PERM_SLOTS-1:0]                 perm_active_s2_q;
  post_word_t       [       SLOTS-1:0]                 shift_cn_word_s2;
  logic                                                core_cn_valid_s2;
  logic                                                core_cn_clear;

  // stage 3
  logic                                                valid_s3_q;
  logic             [      ITER_W-1:0]                 iter_s3_q;
  logic                                                last_s3_q;
  logic                                                sweep_s3_q;
  row_slots_t                                          row_s3_q;
  logic             [       ROW_W-1:0]                 layer_s3_q;
  logic             [         Z_W-1:0]                 z_next;

  // stage 4
  logic                                                valid_s4_q;
  logic             [      ITER_W-1:0]                 iter_s4_q;
  logic                                                last_s4_q;
  logic                                                sweep_s4_q;
  row_slots_t                                          row_s4_q;
  logic             [       SLOTS-1:0][     COL_W-1:0] core_post_wb_col_s4;
  logic             [       SLOTS-1:0][   SHIFT_W-1:0] core_shift_amount_s4;
  logic             [       SLOTS-1:0][       Z_W-1:0] core_wrap_amount_s4_q;
  logic             [       SLOTS-1:0]                 core_post_wb_slot_valid_s4;
  logic             [  PERM_SLOTS-1:0]                 perm_s4_q;
  perm_setting_t    [  PERM_SLOTS-1:0]                 perm_setting_s4_q;
  lane_mask_t       [  PERM_SLOTS-1:0]                 perm_active_s4_q;
  logic             [  PERM_SLOTS-1:0]                 perm_s3;
  perm_setting_t    [  PERM_SLOTS-1:0]                 perm_setting_s3;
  lane_mask_t       [  PERM_SLOTS-1:0]                 perm_active_s3;
  logic                                                cn_core_valid_s4;
  delta_word_t      [       SLOTS-1:0]                 cn_core_delta_s4;
  delta_word_t      [       SLOTS-1:0]                 shift_post_delta_s4;
  logic                                                core_post_wb_valid_s4;
  logic                                                post_core_wb_flip_s4;
  logic                                                pipe_busy;

  // verdicts
  logic                                                conv_core_verdict_valid;
  logic                                                conv_core_converged;
  logic                                                conv_core_sweep;
  logic             [      ITER_W-1:0]                 conv_core_iter;
  core_verdict_t                                       conv_control_verdict;
  logic                                                squash_q;
  logic                                                wb_kill;

  // post-processor
  logic                                                osd_done;
  logic                                                osd_solved;
  logic             [  OSD_COST_W-1:0]                 osd_cost;
  logic             [CORRECTION_W-1:0]                 osd_correction;
  core_osd_window_t                                    osd_control_window;
  lane_mask_t       [      MB_MAX-1:0]                 osd_carry_patch;
  logic             [       COL_W-1:0]                 core_post_conf_col;

  // A slot position with its permutation enable set is never a circulant slot, so its valid bit is
  // cleared here for every unit of the core and the post-processor.
  assign desc_bank_cfg = store_cfg_i[ingest_core_desc_i.bank];

  always_comb begin
    desc_cfg = desc_bank_cfg;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
        desc_perm[r][k] = (desc_bank_cfg.dem.nx != '0) && desc_bank_cfg.dem.perm_enable[r][k];
        if (desc_bank_cfg.dem.perm_enable[r][k]) begin
          desc_cfg.rows[r][PERM_FIRST_SLOT+k].valid = 1'b0;
        end
      end
    end
  end

  // block-column masks of the rows, the DEM word last, held for the job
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
      desc_mask[r][DEM_COL] = |desc_perm[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_mask_q <= '0;
      job_perm_q <= '0;
    end else if (control_core_step.load) begin
      job_mask_q <= desc_mask;
      job_perm_q <= desc_perm;
    end
  end

  // settings and masks of the bound bank, which never changes under a job
  assign job_bank_perm = store_perm_i[control_core_job.desc.bank];

  // job state machine, confidence and post-processor passes, result token
  imb_core_control u_control (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .ingest_core_desc_i         (ingest_core_desc_i),
      .ingest_core_desc_valid_i   (ingest_core_desc_valid_i),
      .core_ingest_desc_ready_o   (core_ingest_desc_ready_o),
      .core_control_desc_cfg_i    (desc_cfg),
      .decision_core_expired_i    (decision_core_expired_i),
      .control_core_job_o         (control_core_job),
      .control_core_dem_lanes_o   (control_core_dem_lanes),
      .control_core_step_o        (control_core_step),
      .init_control_status_i      (init_core_status),
      .conv_control_verdict_i     (conv_control_verdict),
      .core_control_pipe_busy_i   (pipe_busy),
      .carry_control_pending_i    (carry_core_pending),
      .core_conf_start_o          (core_conf_start_o),
      .conf_core_result_i         (conf_core_result_i),
      .core_osd_start_o           (core_osd_start_o),
      .core_osd_abort_o           (core_osd_abort_o),
      .osd_control_result_valid_i (osd_core_result_i.valid),
      .osd_core_event_i           (osd_core_event_i),
      .osd_control_window_i       (osd_control_window),
      .core_decision_token_o      (core_decision_token_o),
      .core_decision_token_valid_o(core_decision_token_valid_o),
      .decision_core_token_ready_i(decision_core_token_ready_i),
      .core_ingest_release_o      (core_ingest_release_o),
      .core_ingest_remaining_o    (core_ingest_remaining_o),
      .store_job_cycles_i         (store_job_cycles_i),
      .core_regfile_busy_o        (core_regfile_busy_o),
      .core_stats_window_o        (core_stats_window_o),
      .core_stats_osd_o           (core_stats_osd_o)
  );

  // prior reads and the posterior initialization
  imb_core_init u_init (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .control_init_job_i      (control_core_job),
      .control_init_step_i     (control_core_step),
      .control_init_dem_lanes_i(control_core_dem_lanes),
      .core_store_llr_req_o    (core_store_llr_req_o),
      .store_core_llr_rdata_i  (store_core_llr_rdata_i),
      .core_init_flags_i       (ingest_core_flags_i[control_core_job.desc.window]),
      .init_post_write_o       (init_post_write),
      .init_core_status_o      (init_core_status)
  );

  // layer scheduler
  assign core_sched_start = init_core_status.done && !init_core_status.zero_window && !control_core_step.expired;
  assign core_sched_sweep = control_core_step.cap;
  assign core_sched_stop = squash_q || control_core_step.stop || control_core_step.cancel;

  // A middle window carries once its posteriors are final. After the cap the
  // scheduler holds the carry back until its check-only sweep is issued. With
  // the post-processor enabled the carry waits for the sweep verdict instead,
  // and for an unconverged window until the post-processor has ended.
  assign core_sched_carry = control_core_job.desc.middle
                          && (control_core_step.stop || (init_core_status.done && init_core_status.zero_window)
                              || (control_core_step.cap && !control_core_job.cfg.osd.enable)
                              || (control_core_step.sweep && conv_core_converged && control_core_job.cfg.osd.enable)
                              || control_core_step.osd_take);

  imb_scheduler u_scheduler (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .core_sched_start_i      (core_sched_start),
      .core_sched_sweep_i      (core_sched_sweep),
      .core_sched_stop_i       (core_sched_stop),
      .core_sched_carry_i      (core_sched_carry),
      .core_sched_mb_i         (control_core_job.cfg.geometry.mb),
      .core_sched_cap_i        (control_core_job.cfg.iter_cap),
      .core_sched_mask_i       (job_mask_q),
      .core_sched_rows_i       (control_core_job.cfg.rows),
      .core_sched_perm_i       (job_perm_q),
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
      .core_carry_load_i           (control_core_step.load),
      .core_carry_rows_i           (desc_cfg.rows),
      .core_carry_commit_rounds_i  (desc_cfg.sliding.commit_rounds),
      .core_carry_beats_per_round_i(desc_cfg.geometry.beats_per_round),
      .core_carry_commit_mask_i    (desc_cfg.sliding.commit_mask),
      .carry_sched_skip_o          (carry_sched_skip),
      .carry_sched_valid_o         (carry_sched_valid),
      .core_carry_start_i          (core_sched_carry),
      .core_carry_window_i         (control_core_job.desc.window),
      .core_carry_valid_s2_i       (carry_s2_q),
      .core_carry_last_s2_i        (last_s2_q),
      .core_carry_row_s2_i         (layer_s2_q),
      .core_carry_lane_valid_i     (control_core_job.lane_valid),
      .conv_carry_parity_s2_i      (conv_core_parity_s2),
      .osd_carry_patch_i           (osd_carry_patch),
      .carry_ingest_write_o        (core_ingest_carry_o),
      .carry_core_release_o        (carry_core_release),
      .carry_core_pending_o        (carry_core_pending)
  );

  // stage 1, slot row from the issue register
  // padded to a power of two, so a layer index never reads past the window
  assign window_rows_s1 = $bits(window_rows_s1)'(ingest_core_syndrome_i[control_core_job.desc.window]);
  assign syndrome_s1 = window_rows_s1[sched_core_layer_s1];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_s1
    assign core_post_read_col_s1[slot] = sched_core_row_s1[slot].col;
    assign core_shift_amount_s1[slot]  = sched_core_row_s1[slot].shift;
  end

  // permutation slots of the issued row
  always_comb begin
    perm_s1 = '0;
    perm_setting_s1 = '0;
    perm_active_s1 = '0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      if (sched_core_layer_s1 == ROW_W'(r)) begin
        perm_s1 = job_perm_q[r];
        for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
          perm_setting_s1[k] = job_bank_perm[r][k].setting;
          perm_active_s1[k]  = job_bank_perm[r][k].mask & control_core_job.lane_valid & {Z_MAX{job_perm_q[r][k]}};
        end
      end
    end
  end

  // A carry XORs only the committed DEM columns, so the other lanes of the DEM word enter as 0.
  assign dem_keep_s1 = sched_core_carry_s1 ? control_core_job.cfg.dem.commit_mask : '1;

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
      perm_s2_q <= '0;
      perm_active_s2_q <= '0;
    end else if (sched_core_valid_s1) begin
      layer_s2_q <= sched_core_layer_s1;
      iter_s2_q <= sched_core_iter_s1;
      last_s2_q <= sched_core_last_s1;
      sweep_s2_q <= sched_core_sweep_s1;
      row_s2_q <= sched_core_row_s1;
      syndrome_s2_q <= syndrome_s1;
      perm_s2_q <= perm_s1;
      perm_active_s2_q <= perm_active_s1;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_s2
    assign slot_valid_s2[slot] = row_s2_q[slot].valid;
  end

  // The check-only sweep reads and checks but never enters the check nodes.
  assign core_cn_valid_s2 = valid_s2_q && !sweep_s2_q;
  assign core_cn_clear = control_core_step.start;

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
      layer_s3_q <= '0;
    end else if (valid_s2_q) begin
      iter_s3_q  <= iter_s2_q;
      last_s3_q  <= last_s2_q;
      sweep_s3_q <= sweep_s2_q;
      row_s3_q   <= row_s2_q;
      layer_s3_q <= layer_s2_q;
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

  // Stage 4 takes the settings and masks of its row from the bank a cycle ahead, so the inverse
  // networks start from flops.
  always_comb begin
    perm_s3 = '0;
    perm_setting_s3 = '0;
    perm_active_s3 = '0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      if (layer_s3_q == ROW_W'(r)) begin
        perm_s3 = job_perm_q[r];
        for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
          perm_setting_s3[k] = job_bank_perm[r][k].setting;
          perm_active_s3[k]  = job_bank_perm[r][k].mask & control_core_job.lane_valid & {Z_MAX{job_perm_q[r][k]}};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_s4_q <= '0;
      perm_active_s4_q <= '0;
    end else if (valid_s3_q) begin
      perm_s4_q <= perm_s3;
      perm_active_s4_q <= perm_active_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      perm_setting_s4_q <= perm_setting_s3;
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
  assign z_next = control_core_step.load ? desc_cfg.geometry.z : control_core_job.cfg.geometry.z;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_wrap_amount_s4_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        core_wrap_amount_s4_q[slot] <= z_next - Z_W'(valid_s3_q ? row_s3_q[slot].shift : row_s4_q[slot].shift);
      end
    end
  end

  // write-back squash from a converged verdict or an abort to the next job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_q <= 1'b0;
    end else if (control_core_step.start) begin
      squash_q <= 1'b0;
    end else if (control_core_step.stop || control_core_step.cancel) begin
      squash_q <= 1'b1;
    end
  end

  // The verdict on iteration k is visible one cycle after its last write-back,
  // which is the first write-back cycle of iteration k+1. It gates that cycle directly.
  assign wb_kill = squash_q || control_core_step.stop || control_core_step.drain;
  assign core_post_wb_valid_s4 = valid_s4_q && cn_core_valid_s4 && !sweep_s4_q && !wb_kill;

  // the post-processor reads the posteriors through the confidence port
  assign core_post_conf_col = control_core_step.osd ? osd_core_post_col_i : conf_core_post_col_i;

  // datapath
  imb_posterior u_posterior (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_post_init_valid_i   (init_post_write.valid),
      .core_post_init_col_i     (init_post_write.col),
      .core_post_init_word_i    (init_post_write.word),
      .core_post_read_col_i     (core_post_read_col_s1),
      .core_post_read_dem_keep_i(dem_keep_s1),
      .post_core_read_word_o    (post_core_read_word_s1),
      .core_post_wb_valid_i     (core_post_wb_valid_s4),
      .core_post_wb_slot_valid_i(core_post_wb_slot_valid_s4),
      .core_post_wb_col_i       (core_post_wb_col_s4),
      .core_post_wb_delta_i     (shift_post_delta_s4),
      .post_core_wb_flip_o      (post_core_wb_flip_s4),
      .core_post_dem_wb_slot_i  (perm_s4_q),
      .core_post_dem_lanes_i    (control_core_dem_lanes),
      .conf_post_col_i          (core_post_conf_col),
      .post_conf_word_o         (core_conf_post_word_o)
  );

  imb_shifter_net #(
      .CONTROLS_GIVEN(1'b1)
  ) u_shifter_net (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .z_i             (control_core_job.cfg.geometry.z),
      .fwd_valid_s1_i  (sched_core_valid_s1),
      .fwd_word_s1_i   (post_core_read_word_s1),
      .fwd_shift_s1_i  (core_shift_amount_s1),
      .fwd_word_s2_o   (shift_cn_word_s2),
      .fwd_perm_s1_i   (perm_s1),
      .fwd_setting_s1_i(perm_setting_s1),
      .inv_delta_s4_i  (cn_core_delta_s4),
      .inv_shift_s4_i  (core_shift_amount_s4),
      .inv_wrap_s4_i   (core_wrap_amount_s4_q),
      .inv_lane_valid_i(control_core_job.lane_valid),
      .inv_delta_s4_o  (shift_post_delta_s4),
      .inv_perm_s4_i   (perm_s4_q),
      .inv_setting_s4_i(perm_setting_s4_q),
      .inv_active_s4_i (perm_active_s4_q)
  );

  imb_cn_array u_cn_array (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .norm_i                  (control_core_job.cfg.norm),
      .core_cn_clear_i         (core_cn_clear),
      .core_cn_valid_s2_i      (core_cn_valid_s2),
      .core_cn_layer_s2_i      (layer_s2_q),
      .core_cn_slot_valid_s2_i (slot_valid_s2),
      .core_cn_lane_valid_s2_i (control_core_job.lane_valid),
      .core_cn_perm_s2_i       (perm_s2_q),
      .core_cn_perm_active_s2_i(perm_active_s2_q),
      .core_cn_syndrome_s2_i   (syndrome_s2_q),
      .shift_cn_word_s2_i      (shift_cn_word_s2),
      .cn_core_valid_s4_o      (cn_core_valid_s4),
      .cn_core_delta_s4_o      (cn_core_delta_s4)
  );

  imb_convergence u_convergence (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_conv_clear_i         (control_core_step.start),
      .core_conv_valid_s1_i      (issue_valid_s1),
      .core_conv_first_s1_i      (sched_core_first_s1),
      .core_conv_parity_s1_i     (sched_core_iter_s1[0]),
      .core_conv_valid_s2_i      (valid_s2_q),
      .core_conv_parity_s2_i     (iter_s2_q[0]),
      .core_conv_slot_valid_s2_i (slot_valid_s2),
      .core_conv_lane_valid_s2_i (control_core_job.lane_valid),
      .core_conv_perm_s2_i       (perm_s2_q),
      .core_conv_perm_active_s2_i(perm_active_s2_q),
      .core_conv_syndrome_s2_i   (syndrome_s2_q),
      .shift_conv_word_s2_i      (shift_cn_word_s2),
      .conv_core_parity_s2_o     (conv_core_parity_s2),
      .post_conv_flip_s4_i       (post_core_wb_flip_s4),
      .core_conv_valid_s4_i      (valid_s4_q),
      .core_conv_last_s4_i       (last_s4_q),
      .core_conv_sweep_s4_i      (sweep_s4_q),
      .core_conv_iter_s4_i       (iter_s4_q),
      .conv_core_verdict_valid_o (conv_core_verdict_valid),
      .conv_core_converged_o     (conv_core_converged),
      .conv_core_sweep_o         (conv_core_sweep),
      .conv_core_iter_o          (conv_core_iter)
  );

  // verdict to the state machine
  always_comb begin
    conv_control_verdict.valid = conv_core_verdict_valid;
    conv_control_verdict.converged = conv_core_converged;
    conv_control_verdict.sweep = conv_core_sweep;
    conv_control_verdict.iter = conv_core_iter;
  end

  // post-processor residual and result of the window
  assign core_osd_rows_o = control_core_job.cfg.rows;
  assign core_osd_lane_valid_o = control_core_job.lane_valid;
  assign core_osd_dem_active_o = control_core_dem_lanes;

  imb_core_osd u_core_osd (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_osd_clear_i         (control_core_step.start),
      .core_osd_sweep_row_s2_i  (layer_s2_q),
      .core_osd_sweep_valid_s2_i(valid_s2_q && sweep_s2_q),
      .core_osd_lane_valid_i    (control_core_job.lane_valid),
      .conv_osd_parity_s2_i     (conv_core_parity_s2),
      .osd_core_residual_o      (core_osd_residual_o),
      .core_osd_active_i        (control_core_step.osd && !control_core_step.expired),
      .core_osd_logicals_i      (control_core_job.cfg.logicals),
      .osd_core_result_i        (osd_core_result_i),
      .osd_core_patch_i         (osd_core_patch_i),
      .osd_core_done_o          (osd_done),
      .osd_core_solved_o        (osd_solved),
      .osd_core_cost_o          (osd_cost),
      .osd_core_correction_o    (osd_correction),
      .osd_carry_patch_o        (osd_carry_patch)
  );

  always_comb begin
    osd_control_window.done = osd_done;
    osd_control_window.solved = osd_solved;
    osd_control_window.cost = osd_cost;
    osd_control_window.correction = osd_correction;
  end

endmodule
