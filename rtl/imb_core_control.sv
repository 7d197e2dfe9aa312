module imb_core_control
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job intake
    input  job_desc_t                ingest_core_desc_i,
    input  logic                     ingest_core_desc_valid_i,
    output logic                     core_ingest_desc_ready_o,
    input  bank_cfg_t                core_control_desc_cfg_i,
    input  logic       [WINDOWS-1:0] decision_core_expired_i,
    output core_job_t                control_core_job_o,
    output lane_mask_t               control_core_dem_lanes_o,
    output core_step_t               control_core_step_o,

    // initialization and pipeline
    input core_init_t    init_control_status_i,
    input core_verdict_t conv_control_verdict_i,
    input logic          core_control_pipe_busy_i,
    input logic          carry_control_pending_i,

    // confidence pass
    output conf_start_t  core_conf_start_o,
    input  conf_result_t conf_core_result_i,

    // ordered-statistics post-processor
    output osd_start_t       core_osd_start_o,
    output logic             core_osd_abort_o,
    input  logic             osd_control_result_valid_i,
    input  osd_event_t       osd_core_event_i,
    input  core_osd_window_t osd_control_window_i,

    // result token and remaining time
    output core_token_t                                core_decision_token_o,
    output logic                                       core_decision_token_valid_o,
    input  logic                                       decision_core_token_ready_i,
    output window_event_t                              core_ingest_release_o,
    output logic          [CYCLES_W-1:0]               core_ingest_remaining_o,
    input  logic          [   BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,
    output logic                                       core_regfile_busy_o,
    output logic                                       core_stats_window_o,
    output osd_event_t                                 core_stats_osd_o
);

  // cycles charged for a descriptor that is returned without decoding
  localparam logic [CYCLES_W-1:0] FAST_RETURN_CYCLES = CYCLES_W'(4);
  localparam int unsigned REMAINING_SUM_W = CYCLES_W + 1;

  // job context
  core_state_e                       state_q;
  // Frame-error jobs and the decision fields of the bank never reach the
  // decoding path, so parts of these are held but not read.
  /* verilator lint_off UNUSEDSIGNAL */
  job_desc_t                         job_q;
  bank_cfg_t                         job_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_mask_t                        job_lane_valid_q;
  lane_mask_t                        job_dem_lanes_q;
  lane_mask_t                        commit_dem_lanes;
  logic                              job_expired;
  logic                              job_active;
  logic                              desc_accept;
  logic                              desc_expired;
  logic                              job_start;
  logic                              job_abort;

  // end of the initialization
  logic                              init_done;
  logic                              init_zero_window;
  logic                              init_zero_decision;

  // verdicts
  logic                              verdict_stop;
  logic                              verdict_cap;
  logic                              verdict_sweep;

  // finish
  logic                              sweep_pending_q;
  logic                              conf_busy_q;
  logic                              conf_done_q;
  logic        [         CONF_W-1:0] conf_confidence_q;
  logic        [   CORRECTION_W-1:0] conf_correction_q;
  logic                              converged_q;
  logic        [         ITER_W-1:0] iterations_q;
  logic                              conf_start;
  conf_start_t                       conf_start_q;
  logic                              window_zero_q;
  logic                              finish_ready;
  logic                              window_end;

  // post-processor
  logic                              osd_wanted;
  logic                              osd_start;
  logic                              osd_take;

  // attempt
  logic                              attempt_core_converged;
  logic        [         ITER_W-1:0] attempt_core_iterations;
  logic        [         CONF_W-1:0] attempt_core_confidence;
  logic        [   CORRECTION_W-1:0] attempt_core_correction;
  logic                              attempt_core_osd;
  logic        [     OSD_COST_W-1:0] attempt_core_osd_cost;
  logic        [       ERASED_W-1:0] attempt_core_erased;

  // token
  core_token_t                       token_q;
  logic                              token_valid_q;
  logic                              token_handshake;
  logic                              token_load;
  core_token_t                       token_d;
  logic                              stats_window_q;

  // remaining time
  logic        [       CYCLES_W-1:0] remaining_q;
  logic        [REMAINING_SUM_W-1:0] remaining_sum;

  // a middle window has no deadline of its own
  assign job_expired = decision_core_expired_i[job_q.window] && !job_q.middle;
  assign job_active = (state_q == CORE_INIT) || (state_q == CORE_DECODE) || (state_q == CORE_FINISH)
                    || (state_q == CORE_OSD);
  assign job_abort = job_active && job_expired;

  assign core_ingest_desc_ready_o = (state_q == CORE_IDLE);
  assign desc_accept = ingest_core_desc_valid_i && core_ingest_desc_ready_o;
  assign desc_expired = decision_core_expired_i[ingest_core_desc_i.window] && !ingest_core_desc_i.middle;
  assign job_start = desc_accept && !ingest_core_desc_i.frame_error && !desc_expired;

  // The bank is bound to the job until its token is taken, so its
  // configuration is held here and the bank select stays off the pipeline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cfg_q <= '0;
    end else if (desc_accept) begin
      job_cfg_q <= core_control_desc_cfg_i;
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
          if (!core_control_pipe_busy_i) begin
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
        job_lane_valid_q[lane] <= (Z_W'(lane) < core_control_desc_cfg_i.geometry.z);
      end
    end
  end

  // DEM lanes below NX, independent of z
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_dem_lanes_q <= '0;
    end else if (desc_accept) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        job_dem_lanes_q[lane] <= (NX_W'(lane) < core_control_desc_cfg_i.dem.nx);
      end
    end
  end

  always_comb begin
    control_core_job_o.desc = job_q;
    control_core_job_o.cfg = job_cfg_q;
    control_core_job_o.lane_valid = job_lane_valid_q;
  end

  assign control_core_dem_lanes_o = job_dem_lanes_q;
  assign commit_dem_lanes = job_q.middle ? (job_dem_lanes_q & job_cfg_q.dem.commit_mask) : job_dem_lanes_q;

  // end of the initialization
  assign init_done = init_control_status_i.done;
  assign init_zero_window = init_control_status_i.zero_window;
  assign init_zero_decision = init_zero_window && !job_q.middle;

  // verdicts
  assign verdict_stop = (state_q == CORE_DECODE) && conv_control_verdict_i.valid && !conv_control_verdict_i.sweep
                        && conv_control_verdict_i.converged;
  assign verdict_cap = (state_q == CORE_DECODE) && conv_control_verdict_i.valid && !conv_control_verdict_i.sweep
                       && !conv_control_verdict_i.converged && (conv_control_verdict_i.iter >= job_cfg_q.iter_cap);
  assign verdict_sweep = (state_q == CORE_FINISH) && conv_control_verdict_i.valid && conv_control_verdict_i.sweep;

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
      iterations_q <= conv_control_verdict_i.iter;
      sweep_pending_q <= verdict_cap;
    end else if (verdict_sweep) begin
      converged_q <= conv_control_verdict_i.converged;
      sweep_pending_q <= 1'b0;
    end
  end

  // steps of the job to the pipeline and the initialization
  always_comb begin
    control_core_step_o.load = desc_accept;
    control_core_step_o.start = job_start;
    control_core_step_o.expired = job_expired;
    control_core_step_o.cancel = job_abort;
    control_core_step_o.stop = verdict_stop;
    control_core_step_o.cap = verdict_cap;
    control_core_step_o.sweep = verdict_sweep;
    control_core_step_o.osd_take = osd_take;
    control_core_step_o.init = (state_q == CORE_INIT);
    control_core_step_o.drain = (state_q == CORE_DRAIN);
    control_core_step_o.osd = (state_q == CORE_OSD);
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
        conf_start_q.dem <= (job_cfg_q.dem.nx != '0);
        conf_start_q.dem_mask <= commit_dem_lanes;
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
  assign osd_wanted = job_cfg_q.osd.enable && !converged_q && !window_zero_q && !osd_control_window_i.done;
  assign osd_start = (state_q == CORE_FINISH) && conf_done_q && !sweep_pending_q && osd_wanted && !job_expired;

  // As in decoding, only a token presented by the expiry cycle is a normal
  // result, so a result that arrives in that cycle is dropped.
  assign osd_take = (state_q == CORE_OSD) && osd_control_result_valid_i && !job_expired;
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
    core_osd_start_o.dem = (job_cfg_q.dem.nx != '0);
    core_osd_start_o.dem_mask = commit_dem_lanes;
  end

  // Passes that end with a result count in their result cycle. A pass
  // abandoned by an expiry, also in that cycle, never counts.
  assign core_stats_osd_o = osd_take ? osd_core_event_i : '0;

  // A middle window ends when its carry is written and its confidence result
  // is in. It leaves no token and folds into the attempt.
  assign finish_ready = (conf_done_q || window_zero_q) && !sweep_pending_q && !carry_control_pending_i && !osd_wanted;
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
      .core_attempt_correction_i(conf_correction_q ^ osd_control_window_i.correction),
      .core_attempt_solved_i    (osd_control_window_i.solved),
      .core_attempt_cost_i      (osd_control_window_i.cost),
      .core_attempt_erased_i    (init_control_status_i.erased),
      .attempt_core_converged_o (attempt_core_converged),
      .attempt_core_iterations_o(attempt_core_iterations),
      .attempt_core_confidence_o(attempt_core_confidence),
      .attempt_core_correction_o(attempt_core_correction),
      .attempt_core_osd_o       (attempt_core_osd),
      .attempt_core_osd_cost_o  (attempt_core_osd_cost),
      .attempt_core_erased_o    (attempt_core_erased)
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
        token_d.erased = attempt_core_erased;
        token_load = init_done && init_zero_decision && !job_expired;
      end
      CORE_FINISH: begin
        token_d.converged = attempt_core_converged;
        token_d.iterations = attempt_core_iterations;
        token_d.confidence = attempt_core_confidence;
        token_d.correction = attempt_core_correction;
        token_d.osd = attempt_core_osd;
        token_d.osd_cost = attempt_core_osd_cost;
        token_d.erased = attempt_core_erased;
        token_load = finish_ready && !job_expired && !job_q.middle;
      end
      CORE_OSD: begin
        token_d.converged = attempt_core_converged;
        token_d.iterations = attempt_core_iterations;
        token_d.confidence = attempt_core_confidence;
        token_d.correction = attempt_core_correction;
        token_d.osd = attempt_core_osd;
        token_d.osd_cost = attempt_core_osd_cost;
        token_d.erased = attempt_core_erased;
        token_load = osd_take && !job_q.middle;
      end
      CORE_DRAIN: begin
        token_d.status = STATUS_TIMEOUT;
        token_load = !core_control_pipe_busy_i;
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
