module imb_core_sva
  import imb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input bank_cfg_array_t  store_cfg_i,
    input bank_perm_array_t store_perm_i,

    // ports of the core
    input job_desc_t                                     ingest_core_desc_i,
    input logic                                          ingest_core_desc_valid_i,
    input logic                                          core_ingest_desc_ready_o,
    input window_syndrome_t [ WINDOWS-1:0]               ingest_core_syndrome_i,
    input window_event_t                                 core_ingest_release_o,
    input carry_write_t                                  core_ingest_carry_o,
    input logic             [CYCLES_W-1:0]               core_ingest_remaining_o,
    input logic             [   BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,
    input logic             [   COL_W-1:0]               core_post_conf_col,
    input post_word_t                                    core_conf_post_word_o,
    input logic             [ WINDOWS-1:0]               decision_core_expired_i,
    input core_token_t                                   core_decision_token_o,
    input logic                                          core_decision_token_valid_o,
    input logic                                          decision_core_token_ready_i,
    input logic                                          core_stats_window_o,

    // post-processor
    input osd_start_t       core_osd_start_o,
    input logic             core_osd_abort_o,
    input osd_result_t      osd_core_result_i,
    input window_syndrome_t osd_core_patch_i,
    input osd_event_t       core_stats_osd_o,
    input logic             conf_done_q,

    // issue and write-back
    input logic                                   sched_core_valid_s1,
    input logic        [    ROW_W-1:0]            sched_core_layer_s1,
    input logic        [   ITER_W-1:0]            sched_core_iter_s1,
    input logic                                   sched_core_sweep_s1,
    input logic                                   sched_core_carry_s1,
    input logic                                   sched_core_last_s1,
    input logic                                   core_cn_valid_s2,
    input table_req_t                             core_store_llr_req_o,
    input logic        [LLR_ROW_W-1:0]            store_core_llr_rdata_i,
    input flag_words_t [  WINDOWS-1:0]            ingest_core_flags_i,
    input core_job_t                              control_core_job,
    input core_init_t                             init_core_status,
    input logic                                   post_init_valid,
    input logic        [    COL_W-1:0]            post_init_col,
    input post_word_t                             post_init_word,
    input logic                                   core_post_wb_valid_s4,
    input logic        [    SLOTS-1:0]            core_post_wb_slot_valid_s4,
    input logic        [    SLOTS-1:0][COL_W-1:0] core_post_wb_col_s4,
    input delta_word_t [    SLOTS-1:0]            shift_post_delta_s4,

    // verdicts and the confidence pass
    input logic                      conv_core_verdict_valid,
    input logic                      conv_core_converged,
    input logic                      conv_core_sweep,
    input logic         [ITER_W-1:0] conv_core_iter,
    input logic                      conf_start,
    input logic                      conf_busy_q,
    input conf_start_t               core_conf_start_o,
    input conf_result_t              conf_core_result_i,

    // carry and the end of a middle window
    input logic carry_core_release,
    input logic window_end,
    input logic window_zero_q,

    // attempt accumulator
    input logic                    attempt_converged_q,
    input logic [      ITER_W-1:0] attempt_iterations_q,
    input logic [      CONF_W-1:0] attempt_confidence_q,
    input logic [CORRECTION_W-1:0] attempt_correction_q,

    // held configuration and the write-back flip
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cfg_t job_cfg_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      post_core_wb_flip_s4,
    input logic      osd_done,

    // DEM columns
    input lane_mask_t                  control_core_dem_lanes,
    input logic       [PERM_SLOTS-1:0] perm_s4_q,
    input lane_mask_t                  core_osd_dem_active_o
);

  localparam int unsigned AGE_W = $clog2(PIPE_DEPTH + 1);
  localparam int unsigned JOB_AGE_W = CYCLES_W + 1;
  localparam logic [3:0] ABORT_LIMIT = 4'd8;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [BENES_N-1:0][BENES_LOG-1:0] lane_index_t;

  // bank as the job holds it: an enabled permutation position is never a circulant slot
  function automatic bank_cfg_t circulant_cfg(input bank_cfg_t cfg);
    bank_cfg_t result;
    result = cfg;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
        if (cfg.dem.perm_enable[r][k]) begin
          result.rows[r][PERM_FIRST_SLOT+k].valid = 1'b0;
        end
      end
    end
    return result;
  endfunction

  function automatic lane_mask_t dem_lane_mask(input logic [NX_W-1:0] nx);
    lane_mask_t mask;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      mask[lane] = (lane < int'(nx));
    end
    return mask;
  endfunction

  // source DEM lane of every check lane through the forward network
  function automatic lane_index_t dem_sources(input logic [PERM_SETTING_W-1:0] setting);
    lane_index_t lanes;
    for (int unsigned lane = 0; lane < BENES_N; lane++) begin
      lanes[lane] = BENES_LOG'(lane);
    end
    for (int unsigned stage = 0; stage < BENES_STAGES; stage++) begin
      int unsigned distance;
      distance = (stage < BENES_LOG) ? stage : 2 * BENES_LOG - 2 - stage;
      for (int unsigned switch_index = 0; switch_index < BENES_N / 2; switch_index++) begin
        if (setting[stage*(BENES_N/2)+switch_index]) begin
          int unsigned low;
          logic [BENES_LOG-1:0] held;
          low = ((switch_index >> distance) << (distance + 1)) | (switch_index & ((1 << distance) - 1));
          held = lanes[low];
          lanes[low] = lanes[low+(1<<distance)];
          lanes[low+(1<<distance)] = held;
        end
      end
    end
    return lanes;
  endfunction

  function automatic post_t saturate(input int value);
    if (value > POST_MAX) begin
      return post_t'(POST_MAX);
    end
    if (value < -POST_MAX) begin
      return post_t'(-POST_MAX);
    end
    return post_t'(value);
  endfunction

  // job in the core
  logic                                    desc_accept;
  logic                                    token_handshake;
  logic                                    outstanding_q;
  logic                                    decoding;
  /* verilator lint_off UNUSEDSIGNAL */
  job_desc_t                               job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    job_expired_at_accept_q;
  logic                                    job_expired_seen_q;
  logic                                    job_aborted_q;
  logic        [JOB_AGE_W-1:0]             job_age_q;
  logic                                    job_stopped_q;
  logic        [   ITER_W-1:0]             job_stop_iter_q;
  logic                                    verdict_stop;
  logic        [          3:0]             abort_age_q;
  logic                                    token_waiting_q;
  core_token_t                             token_held_q;
  logic        [          3:0]             issue_valid_q;
  logic        [          3:0]             issue_sweep_q;
  logic        [          3:0]             issue_carry_q;
  logic        [          2:0][ITER_W-1:0] issue_iter_q;

  logic                                    started_q;
  logic        [   ITER_W-1:0]             last_iter_q;
  logic        [          7:0]             iteration_age_q;
  int                                      iteration_cycles;
  logic                                    iteration_change;

  // layer hazards
  age_t        [   MB_MAX-1:0]             layer_age_q;

  // shadow posteriors
  post_word_t  [   NB_MAX-1:0]             shadow_q;
  post_word_t                              dem_shadow_q;
  logic                                    dem_shadow_known_q;
  logic                                    dem_inactive_delta;
  logic        [   NB_MAX-1:0]             shadow_known_q;
  logic                                    token_check_q;
  logic                                    syndrome_ok_q;
  logic                                    token_first;
  logic                                    token_seen_q;

  assign desc_accept = ingest_core_desc_valid_i && core_ingest_desc_ready_o;
  assign token_handshake = core_decision_token_valid_o && decision_core_token_ready_i;
  assign decoding = outstanding_q && !core_decision_token_valid_o;
  assign verdict_stop = conv_core_verdict_valid && conv_core_converged && !conv_core_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      job_q <= '0;
      job_expired_at_accept_q <= 1'b0;
      job_expired_seen_q <= 1'b0;
      job_aborted_q <= 1'b0;
      job_age_q <= '0;
      job_stopped_q <= 1'b0;
      job_stop_iter_q <= '0;
      abort_age_q <= '0;
    end else if (desc_accept) begin
      outstanding_q <= 1'b1;
      job_q <= ingest_core_desc_i;
      job_expired_at_accept_q <= decision_core_expired_i[ingest_core_desc_i.window];
      job_expired_seen_q <= decision_core_expired_i[ingest_core_desc_i.window];
      job_aborted_q <= 1'b0;
      job_age_q <= '0;
      job_stopped_q <= 1'b0;
      abort_age_q <= '0;
    end else begin
      if (token_handshake || window_end) begin
        outstanding_q <= 1'b0;
      end
      if (decoding && decision_core_expired_i[job_q.window]) begin
        job_expired_seen_q <= 1'b1;
        job_aborted_q <= 1'b1;
      end
      if (decoding && job_aborted_q && !(&abort_age_q)) begin
        abort_age_q <= abort_age_q + 1'b1;
      end
      if (decoding && !(&job_age_q)) begin
        job_age_q <= job_age_q + 1'b1;
      end
      if (verdict_stop && !job_stopped_q) begin
        job_stopped_q   <= 1'b1;
        job_stop_iter_q <= conv_core_iter;
      end
    end
  end

  // one token per window, in order
  a_desc_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_accept |-> !outstanding_q);

  a_token_needs_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_decision_token_valid_o |-> outstanding_q);

  a_token_matches_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o |-> (core_decision_token_o.tag == job_q.tag)
                                    && (core_decision_token_o.window == job_q.window)
                                    && (core_decision_token_o.bank == job_q.bank)
                                    && (core_decision_token_o.outcome == job_q.outcome));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_waiting_q <= 1'b0;
      token_held_q <= '0;
    end else begin
      token_waiting_q <= core_decision_token_valid_o && !decision_core_token_ready_i;
      token_held_q <= core_decision_token_o;
    end
  end

  a_token_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_waiting_q |-> core_decision_token_valid_o && (core_decision_token_o == token_held_q));

  a_release_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_release_o.valid == (token_handshake || window_end));

  a_release_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(token_handshake && window_end));

  a_release_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_release_o.valid |-> (core_ingest_release_o.window == job_q.window));

  // fast returns and timeouts
  a_frame_error_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && job_q.frame_error
    |-> (core_decision_token_o.status == STATUS_FRAME_ERROR));

  a_expired_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && !job_q.frame_error && job_expired_at_accept_q
    |-> (core_decision_token_o.status == STATUS_TIMEOUT));

  a_timeout_needs_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && (core_decision_token_o.status == STATUS_TIMEOUT)
    |-> job_expired_seen_q);

  a_undecoded_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && (core_decision_token_o.status != STATUS_DECODED)
    |-> !core_decision_token_o.converged && (core_decision_token_o.iterations == '0)
        && (core_decision_token_o.confidence == '0) && (core_decision_token_o.correction == '0)
        && !core_decision_token_o.osd && (core_decision_token_o.osd_cost == '0));

  a_iteration_zero_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && (core_decision_token_o.status == STATUS_DECODED)
    && (core_decision_token_o.iterations == '0)
    |-> core_decision_token_o.converged && (core_decision_token_o.correction == '0)
        && (core_decision_token_o.confidence == CONF_W'(CONF_FULL)));

  // core time within the job bound
  a_job_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decoding |-> (job_age_q < JOB_AGE_W'(store_job_cycles_i[job_q.bank])));

  a_remaining_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q |-> (core_ingest_remaining_o != '0));

  a_timeout_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decoding && job_aborted_q |-> (abort_age_q < ABORT_LIMIT));

  // the held configuration equals the bound bank while the job is decoded
  a_job_cfg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decoding |-> (job_cfg_q == circulant_cfg(store_cfg_i[job_q.bank])));

  // no write-back flips a lane in the cycle a job is taken, so the registered flip of the
  // convergence unit loses nothing at its clear
  a_no_flip_at_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_accept |-> !post_core_wb_flip_s4);

  // a layer is never issued within D cycles of its own previous issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_age_q <= {MB_MAX{age_t'(PIPE_DEPTH)}};
    end else begin
      for (int unsigned r = 0; r < MB_MAX; r++) begin
        if (sched_core_valid_s1 && (sched_core_layer_s1 == ROW_W'(r))) begin
          layer_age_q[r] <= age_t'(1);
        end else if (layer_age_q[r] < age_t'(PIPE_DEPTH)) begin
          layer_age_q[r] <= layer_age_q[r] + 1'b1;
        end
      end
    end
  end

  // carry issues never write back, so the hazard does not apply to them
  a_self_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_core_valid_s1 && !sched_core_carry_s1 |-> (layer_age_q[sched_core_layer_s1] >= age_t'(PIPE_DEPTH)));

  // an iteration lasts max(MB, D) cycles
  assign iteration_cycles = (int'(store_cfg_i[job_q.bank].geometry.mb) > PIPE_DEPTH)
                          ? int'(store_cfg_i[job_q.bank].geometry.mb) : PIPE_DEPTH;
  assign iteration_change = sched_core_valid_s1 && !sched_core_sweep_s1 && !sched_core_carry_s1 && started_q
                          && (sched_core_iter_s1 != last_iter_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      last_iter_q <= '0;
      iteration_age_q <= '0;
    end else if (desc_accept) begin
      started_q <= 1'b0;
      iteration_age_q <= '0;
    end else if (sched_core_valid_s1 && !sched_core_sweep_s1 && !sched_core_carry_s1
                 && (!started_q || iteration_change)) begin
      started_q <= 1'b1;
      last_iter_q <= sched_core_iter_s1;
      iteration_age_q <= 8'd1;
    end else if (started_q && (iteration_age_q != '1)) begin
      iteration_age_q <= iteration_age_q + 1'b1;
    end
  end

  a_iteration_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iteration_change |-> (int'(iteration_age_q) == iteration_cycles)
                         && (sched_core_iter_s1 == last_iter_q + 1'b1));

  a_issue_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_core_valid_s1 |-> decoding && !job_aborted_q);

  // no write-back of a squashed layer reaches the posteriors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= '0;
      issue_sweep_q <= '0;
      issue_carry_q <= '0;
      issue_iter_q  <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[2:0], sched_core_valid_s1};
      issue_sweep_q <= {issue_sweep_q[2:0], sched_core_sweep_s1};
      issue_carry_q <= {issue_carry_q[2:0], sched_core_valid_s1 && sched_core_carry_s1};
      issue_iter_q  <= {issue_iter_q[1:0], sched_core_iter_s1};
    end
  end

  a_wb_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_post_wb_valid_s4 |-> issue_valid_q[2] && !issue_sweep_q[2]);

  a_wb_not_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_post_wb_valid_s4 |-> !job_aborted_q
                              && !(job_stopped_q && (issue_iter_q[2] > job_stop_iter_q))
                              && !(verdict_stop && (issue_iter_q[2] > conv_core_iter)));

  a_wb_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_post_wb_valid_s4 |-> decoding);

  // carry issues only read
  a_carry_no_check_nodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_cn_valid_s2 |-> !issue_carry_q[0]);

  a_carry_no_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_post_wb_valid_s4 |-> !issue_carry_q[2]);

  a_carry_no_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conv_core_verdict_valid |-> !issue_carry_q[3]);

  a_carry_issue_middle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_core_valid_s1 && sched_core_carry_s1 |-> decoding && job_q.middle);

  a_conf_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conf_start |-> !conf_busy_q);

  // shadow posteriors, written as the core commands them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= '0;
    end else if (post_init_valid && (post_init_col < COL_W'(NB_MAX))) begin
      shadow_known_q[post_init_col] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_post_wb_valid_s4) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (core_post_wb_slot_valid_s4[slot] && (core_post_wb_col_s4[slot] < COL_W'(NB_MAX))) begin
          for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
            int sum;
            sum = int'(shadow_q[core_post_wb_col_s4[slot]][lane]) + int'(shift_post_delta_s4[slot][lane]);
            shadow_q[core_post_wb_col_s4[slot]][lane] <= saturate(sum);
          end
        end
      end
    end
    if (post_init_valid && (post_init_col < COL_W'(NB_MAX))) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        shadow_q[post_init_col][lane] <= saturate(int'(post_init_word[lane]));
      end
    end
  end

  // DEM word: both permutation slots of a row in one sum
  always_ff @(posedge clk_i) begin
    if (post_init_valid && (post_init_col == COL_W'(DEM_COL))) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        dem_shadow_q[lane] <= saturate(int'(post_init_word[lane]));
      end
    end else if (core_post_wb_valid_s4 && (perm_s4_q != '0)) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        int sum;
        sum = int'(dem_shadow_q[lane]);
        for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
          if (perm_s4_q[k]) begin
            sum = sum + int'(shift_post_delta_s4[PERM_FIRST_SLOT+k][lane]);
          end
        end
        dem_shadow_q[lane] <= saturate(sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dem_shadow_known_q <= 1'b0;
    end else if (post_init_valid && (post_init_col == COL_W'(DEM_COL))) begin
      dem_shadow_known_q <= 1'b1;
    end
  end

  a_dem_shadow_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (core_post_conf_col == COL_W'(DEM_COL)) && dem_shadow_known_q |-> (core_conf_post_word_o == dem_shadow_q));

  // no delta reaches a DEM column at or above NX
  always_comb begin
    dem_inactive_delta = 1'b0;
    for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        if (perm_s4_q[k] && !control_core_dem_lanes[lane] && (shift_post_delta_s4[PERM_FIRST_SLOT+k][lane] != '0)) begin
          dem_inactive_delta = 1'b1;
        end
      end
    end
  end

  a_dem_inactive_delta :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_post_wb_valid_s4 |-> !dem_inactive_delta);

  a_dem_active_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decoding |-> (core_osd_dem_active_o == control_core_dem_lanes)
                 && (control_core_dem_lanes == dem_lane_mask(job_cfg_q.dem.nx)));

  a_shadow_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (core_post_conf_col < COL_W'(NB_MAX)) && shadow_known_q[core_post_conf_col]
    |-> (core_conf_post_word_o == shadow_q[core_post_conf_col]));

  // converged implies the hard decision reproduces the syndrome
  assign token_first = core_decision_token_valid_o && !token_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_seen_q <= 1'b0;
    end else begin
      token_seen_q <= core_decision_token_valid_o && !decision_core_token_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_check_q <= 1'b0;
      syndrome_ok_q <= 1'b1;
    end else begin
      token_check_q <= 1'b0;
      if (token_first && (core_decision_token_o.status == STATUS_DECODED) && core_decision_token_o.converged) begin
        /* verilator lint_off UNUSEDSIGNAL */
        bank_cfg_t cfg;
        /* verilator lint_on UNUSEDSIGNAL */
        logic      ok;
        cfg = circulant_cfg(store_cfg_i[core_decision_token_o.bank]);
        ok  = 1'b1;
        for (int unsigned r = 0; r < MB_MAX; r++) begin
          lane_index_t [PERM_SLOTS-1:0] sources;
          for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
            sources[k] = dem_sources(store_perm_i[core_decision_token_o.bank][r][k].setting);
          end
          for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
            if ((r < int'(cfg.geometry.mb)) && (lane < int'(cfg.geometry.z))) begin
              logic parity;
              parity = ingest_core_syndrome_i[core_decision_token_o.window][r][lane];
              for (int unsigned slot = 0; slot < SLOTS; slot++) begin
                if (cfg.rows[r][slot].valid) begin
                  parity = parity ^ shadow_q[cfg.rows[r][slot].col]
                                            [(lane + int'(cfg.rows[r][slot].shift)) % int'(cfg.geometry.z)]
                                            [POST_W-1];
                end
              end
              for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
                if ((cfg.dem.nx != '0) && cfg.dem.perm_enable[r][k]
                    && store_perm_i[core_decision_token_o.bank][r][k].mask[lane]
                    && (int'(sources[k][lane]) < Z_MAX)) begin
                  parity = parity ^ dem_shadow_q[sources[k][lane]][POST_W-1];
                end
              end
              ok = ok && !parity;
            end
          end
        end
        token_check_q <= 1'b1;
        syndrome_ok_q <= ok;
      end
    end
  end

  a_converged_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_check_q |-> syndrome_ok_q);

  // post-processor: one pass per unconverged window, on a fixed schedule
  localparam int unsigned OSD_AGE_W = CYCLES_W;

  logic                 sweep_issued_q;
  logic                 sweep_verdict_q;
  logic                 sweep_converged_q;
  logic                 osd_open_q;
  logic                 osd_started_q;
  logic                 osd_ended_q;
  logic                 osd_solved_q;
  logic [OSD_AGE_W-1:0] osd_age_q;
  logic [OSD_AGE_W-1:0] osd_due_q;
  logic [OSD_AGE_W-1:0] osd_due;
  logic                 osd_result_taken;
  logic                 osd_expired;

  assign osd_due = OSD_AGE_W'(OSD_FIXED_CYCLES) + OSD_AGE_W'(core_osd_start_o.nb) + OSD_AGE_W'(core_osd_start_o.dem)
                 + OSD_AGE_W'(core_osd_start_o.k)
                 + OSD_AGE_W'(((int'(core_osd_start_o.k) + OSD_GROUP - 1) >> $clog2(
      OSD_GROUP
  )) * 2);
  assign osd_result_taken = osd_open_q && osd_core_result_i.valid && !osd_expired;
  assign osd_expired = decision_core_expired_i[job_q.window] && !job_q.middle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_issued_q <= 1'b0;
      sweep_verdict_q <= 1'b0;
      sweep_converged_q <= 1'b0;
      osd_open_q <= 1'b0;
      osd_started_q <= 1'b0;
      osd_ended_q <= 1'b0;
      osd_solved_q <= 1'b0;
      osd_age_q <= '0;
      osd_due_q <= '0;
    end else if (desc_accept) begin
      sweep_issued_q <= 1'b0;
      sweep_verdict_q <= 1'b0;
      sweep_converged_q <= 1'b0;
      osd_open_q <= 1'b0;
      osd_started_q <= 1'b0;
      osd_ended_q <= 1'b0;
      osd_solved_q <= 1'b0;
    end else begin
      if (sched_core_valid_s1 && sched_core_sweep_s1) begin
        sweep_issued_q <= 1'b1;
      end
      if (conv_core_verdict_valid && conv_core_sweep) begin
        sweep_verdict_q   <= 1'b1;
        sweep_converged_q <= conv_core_converged;
      end
      if (core_osd_start_o.valid) begin
        osd_open_q <= 1'b1;
        osd_started_q <= 1'b1;
        osd_age_q <= OSD_AGE_W'(1);
        osd_due_q <= osd_due;
      end else if (osd_result_taken || core_osd_abort_o) begin
        osd_open_q <= 1'b0;
      end else if (osd_open_q) begin
        osd_age_q <= osd_age_q + 1'b1;
      end
      if (osd_result_taken) begin
        osd_ended_q  <= 1'b1;
        osd_solved_q <= osd_core_result_i.solved;
      end
    end
  end

  a_osd_start_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_start_o.valid |-> decoding && !job_q.frame_error && job_cfg_q.osd.enable && !job_aborted_q
                               && !job_stopped_q && !window_zero_q && sweep_verdict_q && !sweep_converged_q
                               && conf_done_q && !conf_busy_q && !osd_started_q);

  a_osd_start_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_start_o.valid |-> (core_osd_start_o.bank == job_q.bank)
                               && (core_osd_start_o.mb == job_cfg_q.geometry.mb)
                               && (core_osd_start_o.nb == job_cfg_q.geometry.nb)
                               && (core_osd_start_o.z == job_cfg_q.geometry.z)
                               && (core_osd_start_o.k == job_cfg_q.osd.k)
                               && (core_osd_start_o.order == job_cfg_q.osd.order)
                               && (core_osd_start_o.col_mask
                                   == (job_q.middle ? job_cfg_q.sliding.commit_mask : '1))
                               && (core_osd_start_o.dem == (job_cfg_q.dem.nx != '0))
                               && (core_osd_start_o.dem_mask
                                   == (dem_lane_mask(job_cfg_q.dem.nx)
                                       & (job_q.middle ? job_cfg_q.dem.commit_mask : '1))));

  a_osd_result_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_i.valid |-> osd_open_q && (osd_age_q == osd_due_q));

  a_osd_result_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_open_q && (osd_age_q == osd_due_q) && !core_osd_abort_o |-> osd_core_result_i.valid);

  a_osd_abort_on_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_abort_o == (osd_open_q && osd_expired));

  a_osd_no_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) osd_open_q |-> !core_decision_token_valid_o);

  // the confidence pass, and with it its support table reads, has ended
  a_osd_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_open_q |-> !conf_busy_q && !conf_start && !core_conf_start_o.valid && !sched_core_valid_s1);

  a_osd_token_at_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_result_taken && !job_q.middle
    |=> core_decision_token_valid_o && (core_decision_token_o.status == STATUS_DECODED)
        && !core_decision_token_o.converged);

  a_correction_loaded_logicals :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o |-> ((core_decision_token_o.correction >> job_cfg_q.logicals) == '0));

  a_osd_not_converged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && core_decision_token_o.osd |-> !core_decision_token_o.converged);

  a_osd_stats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (core_stats_osd_o.run == osd_result_taken)
    && (core_stats_osd_o.solved == (osd_result_taken && osd_core_result_i.solved)));

  // With the post-processor enabled, a middle window that reached its cap
  // carries after its sweep verdict if converged and after its pass if not.
  a_osd_carry_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_core_valid_s1 && sched_core_carry_s1 && job_cfg_q.osd.enable && sweep_issued_q
    |-> (sweep_verdict_q && sweep_converged_q) || osd_ended_q);

  c_osd_solved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) osd_result_taken && osd_core_result_i.solved);

  c_osd_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_osd_abort_o);

  c_osd_middle_carry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) carry_core_release && osd_solved_q);

  c_osd_middle_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_osd_start_o.valid && job_q.middle);

  c_osd_middle_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    osd_result_taken && job_q.middle && !osd_core_result_i.solved);

  // sliding-window mode: middle windows, carry and the attempt result
  logic              carry_released_q;
  logic [   ROW_W:0] carry_count_q;
  logic [   ROW_W:0] carry_rows;
  logic              carry_data_check_q;
  logic              carry_data_ok_q;
  logic              after_token_q;
  logic              window_end_q;
  logic              sweep_seen_q;
  logic              middle_seen_q;
  logic [2*MB_W-1:0] carry_first;

  assign carry_first = (2 * MB_W)'(job_cfg_q.sliding.commit_rounds)
                     * (2 * MB_W)'(job_cfg_q.geometry.beats_per_round);
  assign carry_rows = (ROW_W + 1)'(int'(job_cfg_q.geometry.mb) - int'(carry_first));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_released_q <= 1'b0;
      carry_count_q <= '0;
      sweep_seen_q <= 1'b0;
    end else if (desc_accept) begin
      carry_released_q <= 1'b0;
      carry_count_q <= '0;
      sweep_seen_q <= 1'b0;
    end else begin
      if (core_ingest_carry_o.valid) begin
        carry_count_q <= carry_count_q + 1'b1;
      end
      if (carry_core_release) begin
        carry_released_q <= 1'b1;
      end
      if (sched_core_valid_s1 && sched_core_sweep_s1) begin
        sweep_seen_q <= 1'b1;
      end
    end
  end

  a_middle_no_frame_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_accept && ingest_core_desc_i.middle |-> !ingest_core_desc_i.frame_error);

  a_middle_no_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q && job_q.middle |-> !decision_core_expired_i[job_q.window]);

  a_middle_carries_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q && job_q.middle |-> (int'(job_cfg_q.geometry.mb) > int'(carry_first)));

  a_no_middle_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_decision_token_valid_o |-> !job_q.middle);

  a_end_only_middle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_end |-> outstanding_q && job_q.middle && !core_decision_token_valid_o);

  // carry rows: into the other buffer, each once and in order, then the release
  a_carry_in_middle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_o.valid |-> decoding && job_q.middle && !carry_released_q);

  a_carry_other_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_o.valid |-> (core_ingest_carry_o.window != job_q.window));

  a_carry_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_o.valid |-> ((ROW_W + 1)'(core_ingest_carry_o.row) == carry_count_q)
                                  && (carry_count_q < carry_rows));

  a_carry_release_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    carry_core_release |-> core_ingest_carry_o.valid && (carry_count_q + 1'b1 == carry_rows));

  a_end_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_end |-> carry_released_q || carry_core_release);

  a_middle_released_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_core_release |-> !carry_released_q);

  // carry row from the syndrome and the committed hard decisions of the shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_data_check_q <= 1'b0;
      carry_data_ok_q <= 1'b1;
    end else begin
      carry_data_check_q <= core_ingest_carry_o.valid;
      if (core_ingest_carry_o.valid) begin
        int unsigned r;
        int unsigned z;
        logic        ok;
        lane_index_t [PERM_SLOTS-1:0] sources;
        r  = int'(core_ingest_carry_o.row) + int'(carry_first);
        z  = int'(job_cfg_q.geometry.z);
        ok = (r < MB_MAX);
        sources = '0;
        if (r < MB_MAX) begin
          for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
            sources[k] = dem_sources(store_perm_i[job_q.bank][r][k].setting);
          end
        end
        for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
          logic parity;
          parity = 1'b0;
          if ((lane < z) && (r < MB_MAX)) begin
            parity = ingest_core_syndrome_i[job_q.window][r][lane];
            for (int unsigned slot = 0; slot < SLOTS; slot++) begin
              if (job_cfg_q.rows[r][slot].valid
                  && job_cfg_q.sliding.commit_mask[job_cfg_q.rows[r][slot].col]) begin
                parity = parity ^ shadow_q[job_cfg_q.rows[r][slot].col]
                                          [(lane + int'(job_cfg_q.rows[r][slot].shift)) % z]
                                          [POST_W-1];
              end
            end
            for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
              if ((job_cfg_q.dem.nx != '0) && job_cfg_q.dem.perm_enable[r][k]
                  && store_perm_i[job_q.bank][r][k].mask[lane] && (int'(sources[k][lane]) < Z_MAX)
                  && job_cfg_q.dem.commit_mask[sources[k][lane]]) begin
                parity = parity ^ dem_shadow_q[sources[k][lane]][POST_W-1];
              end
            end
            if (osd_solved_q) begin
              parity = parity ^ osd_core_patch_i[r][lane];
            end
          end
          ok = ok && (core_ingest_carry_o.data[lane] == parity);
        end
        carry_data_ok_q <= ok;
      end
    end
  end

  a_carry_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_data_check_q |-> carry_data_ok_q);

  // the confidence pass of a middle window covers the committed block-columns only
  a_conf_col_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_conf_start_o.valid
    |-> (core_conf_start_o.col_mask == (job_q.middle ? job_cfg_q.sliding.commit_mask : '1))
        && (core_conf_start_o.dem == (job_cfg_q.dem.nx != '0))
        && (core_conf_start_o.dem_mask
            == (dem_lane_mask(job_cfg_q.dem.nx) & (job_q.middle ? job_cfg_q.dem.commit_mask : '1))));

  // attempt accumulator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_token_q <= 1'b1;
      window_end_q  <= 1'b0;
      middle_seen_q <= 1'b0;
    end else begin
      window_end_q <= window_end;
      if (token_handshake) begin
        after_token_q <= 1'b1;
        middle_seen_q <= 1'b0;
      end else if (desc_accept) begin
        after_token_q <= 1'b0;
      end
      if (window_end) begin
        middle_seen_q <= 1'b1;
      end
    end
  end

  a_attempt_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_accept && after_token_q |-> attempt_converged_q && (attempt_iterations_q == '0)
                                     && (attempt_confidence_q == CONF_W'(CONF_FULL))
                                     && (attempt_correction_q == '0));

  a_stats_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_stats_window_o == (window_end_q
                            || (token_first && (core_decision_token_o.status == STATUS_DECODED))));

  c_carry_after_converged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) carry_core_release && !window_zero_q && !sweep_seen_q);

  c_carry_after_cap_sweep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) carry_core_release && sweep_seen_q);

  c_carry_at_iteration_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) carry_core_release && window_zero_q);

  c_conf_after_carry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decoding && job_q.middle && conf_core_result_i.valid && conf_busy_q && carry_released_q);

  c_attempt_token :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_first && middle_seen_q && (core_decision_token_o.status == STATUS_DECODED));

  c_osd_final_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    osd_result_taken && !job_q.middle && middle_seen_q);

  c_attempt_expiry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_first && middle_seen_q && (core_decision_token_o.status == STATUS_TIMEOUT));

  // the pass result is held only once the decoder has taken it
  a_osd_done_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      osd_done
  ) |-> $past(
      osd_result_taken
  ));

  // erasure-aware priors
  function automatic lane_mask_t erased_lanes(input bank_cfg_t cfg, input flag_words_t flags,
                                              input logic [COL_W-1:0] col, input lane_mask_t lane_valid);
    erasure_source_t source;
    lane_mask_t      lanes;
    if (col == COL_W'(DEM_COL)) begin
      source = cfg.dem.source;
      lanes  = dem_lane_mask(cfg.dem.nx);
    end else begin
      source = cfg.erasure.source[col];
      lanes  = lane_valid;
    end
    if ((cfg.erasure.flag_beats == '0) || !source.enable || (int'(source.word) >= FW_MAX)) begin
      return '0;
    end
    return flags[source.word] & lanes;
  endfunction

  function automatic post_word_t merged_word(input logic [LLR_ROW_W-1:0] rdata, input lane_mask_t erased,
                                             input lane_mask_t lane_valid, input post_t prior);
    post_word_t word;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      if (erased[lane]) begin
        word[lane] = prior;
      end else if (lane_valid[lane]) begin
        word[lane] = post_t'(rdata[lane*LLR_W+:LLR_W]);
      end else begin
        word[lane] = '0;
      end
    end
    return word;
  endfunction

  function automatic logic [ERASED_W-1:0] erased_sum(input logic [ERASED_W-1:0] left,
                                                     input logic [ERASED_W-1:0] right);
    int unsigned sum;
    sum = int'(left) + int'(right);
    return (sum > int'(ERASED_MAX)) ? ERASED_MAX : ERASED_W'(sum);
  endfunction

  logic                      prior_check_q;
  logic       [   COL_W-1:0] prior_col_q;
  lane_mask_t                prior_erased_q;
  lane_mask_t                prior_lane_valid_q;
  lane_mask_t                prior_counted_q;
  post_t                     prior_value_q;
  logic                      window_erased_seen_q;
  logic       [ERASED_W-1:0] window_erased_q;
  logic       [ERASED_W-1:0] attempt_erased_q;
  logic       [ERASED_W-1:0] token_erased;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_check_q <= 1'b0;
      prior_col_q <= '0;
      prior_erased_q <= '0;
      prior_lane_valid_q <= '0;
      prior_counted_q <= '0;
      prior_value_q <= '0;
    end else begin
      prior_check_q <= core_store_llr_req_o.valid;
      if (core_store_llr_req_o.valid) begin
        prior_col_q <= core_store_llr_req_o.col;
        prior_erased_q <= erased_lanes(job_cfg_q, ingest_core_flags_i[job_q.window], core_store_llr_req_o.col,
                                       control_core_job.lane_valid);
        prior_lane_valid_q <= (core_store_llr_req_o.col == COL_W'(DEM_COL))
                            ? dem_lane_mask(job_cfg_q.dem.nx) : control_core_job.lane_valid;
        prior_counted_q <= (core_store_llr_req_o.col == COL_W'(DEM_COL))
                         ? (job_q.middle ? job_cfg_q.dem.commit_mask : '1)
                         : {Z_MAX{!job_q.middle || job_cfg_q.sliding.commit_mask[core_store_llr_req_o.col]}};
        prior_value_q <= post_t'(job_cfg_q.erasure.prior);
      end
    end
  end

  // the posterior of an erased lane starts at the erasure prior, any other lane at the table value
  a_init_prior_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prior_check_q |-> post_init_valid && (post_init_col == prior_col_q)
                      && (post_init_word
                          == merged_word(store_core_llr_rdata_i, prior_erased_q, prior_lane_valid_q, prior_value_q)));

  // window and attempt counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_erased_seen_q <= 1'b0;
      window_erased_q <= '0;
    end else if (desc_accept) begin
      window_erased_seen_q <= 1'b0;
      window_erased_q <= '0;
    end else if (prior_check_q) begin
      window_erased_seen_q <= window_erased_seen_q || (prior_erased_q != '0);
      window_erased_q <= window_erased_q + ERASED_W'($countones(prior_erased_q & prior_counted_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_erased_q <= '0;
    end else if (token_handshake) begin
      attempt_erased_q <= '0;
    end else if (window_end) begin
      attempt_erased_q <= erased_sum(attempt_erased_q, window_erased_q);
    end
  end

  assign token_erased = erased_sum(attempt_erased_q, window_erased_q);

  a_erased_not_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_core_status.done && (window_erased_seen_q || (prior_check_q && (prior_erased_q != '0)))
    |-> !init_core_status.zero_window);

  a_window_erased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_end |-> (init_core_status.erased == window_erased_q));

  a_token_erased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_first |-> (core_decision_token_o.erased
                     == ((core_decision_token_o.status == STATUS_DECODED) ? token_erased : '0)));

  c_erased_middle_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_end && (window_erased_q != '0));

  c_erased_final_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_first && middle_seen_q && (core_decision_token_o.status == STATUS_DECODED) && (window_erased_q != '0));

  c_erased_zero_syndrome :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    init_core_status.done && job_q.zero_syndrome
    && (window_erased_seen_q || (prior_check_q && (prior_erased_q != '0))));

  c_erased_zero_syndrome_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_first && job_q.zero_syndrome && (window_erased_q != '0)
    && (core_decision_token_o.status == STATUS_DECODED) && (core_decision_token_o.iterations == ITER_W'(1)));

endmodule
