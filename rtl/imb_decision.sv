module imb_decision
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // only the decision fields, the erasure limit and the deadline of each bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_cfg_array_t store_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  core_token_t core_decision_token_i,
    input  logic        core_decision_token_valid_i,
    output logic        decision_core_token_ready_o,

    input  close_event_t               ingest_decision_close_i,
    output logic         [WINDOWS-1:0] decision_core_expired_o,
    output bank_event_t                decision_store_release_o,

    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic                   m_axis_tlast_o,

    output stats_event_t decision_stats_event_o
);

  localparam int unsigned ERASED_BIN_W = $clog2(ERASED_HIST_BINS);

  // the erasure fields sit above the older ones, which keep their offsets
  typedef struct packed {
    logic [ERASED_BIN_W-1:0] erased_bin;
    logic                    erased_hist_eligible;
    logic                    limit_reject;
    logic [OSD_COST_W-1:0]   osd_cost;
    logic                    osd_hist_eligible;
    logic                    hist_eligible;
    decision_beat_t          beat;
  } out_entry_t;

  localparam int unsigned ENTRY_W = $bits(out_entry_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1);

  logic       [   OUTCOME_W-1:0][OUTCOME_W-1:0] token_outcome_map;
  logic       [   OUTCOME_W-1:0]                token_check_mask;
  logic       [      CONF_W-1:0]                token_threshold;
  logic                                         token_osd_accept;
  logic       [      CONF_W-1:0]                token_osd_threshold;
  logic       [  OSD_COST_W-1:0]                token_osd_cost_limit;
  logic                                         token_osd_limits_pass;
  logic                                         token_decoded;
  logic       [CORRECTION_W-1:0]                token_correction;
  logic       [   OUTCOME_W-1:0]                token_corrected;
  logic                                         token_checks_pass;
  logic       [    ERASED_W-1:0]                token_erasure_limit;
  logic       [ERASED_BIN_SHIFT_W-1:0]          token_erasure_bin_shift;
  logic       [    ERASED_W-1:0]                token_erased_scaled;
  logic                                         token_over_limit;
  logic                                         token_limit_reject;
  logic       [ERASED_BIN_W-1:0]                token_erased_bin;
  logic                                         token_take;
  out_entry_t                                   fifo_push_entry;
  out_entry_t                                   fifo_pop_entry;
  logic                                         fifo_push_ready;
  logic                                         fifo_pop_valid;
  logic                                         fifo_full;
  // the occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [FIFO_COUNT_W-1:0]                fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         axis_take;

  logic       [     WINDOWS-1:0]                deadline_running_q;
  logic       [     WINDOWS-1:0]                deadline_bank_q;
  logic       [     WINDOWS-1:0][ CYCLES_W-1:0] deadline_count_q;
  logic       [     WINDOWS-1:0]                deadline_expired;

  // outcome correction and accept
  assign token_outcome_map = store_cfg_i[core_decision_token_i.bank].outcome_map;
  assign token_check_mask = store_cfg_i[core_decision_token_i.bank].check_mask;
  assign token_threshold = store_cfg_i[core_decision_token_i.bank].threshold;
  assign token_osd_accept = store_cfg_i[core_decision_token_i.bank].osd.accept;
  assign token_osd_threshold = store_cfg_i[core_decision_token_i.bank].osd.threshold;
  assign token_osd_cost_limit = store_cfg_i[core_decision_token_i.bank].osd.cost_limit;
  assign token_erasure_limit = store_cfg_i[core_decision_token_i.bank].erasure.limit;
  assign token_erasure_bin_shift = store_cfg_i[core_decision_token_i.bank].erasure.bin_shift;
  assign token_decoded = (core_decision_token_i.status == STATUS_DECODED);
  assign token_correction = token_decoded ? core_decision_token_i.correction : '0;

  always_comb begin
    for (int check = 0; check < OUTCOME_W; check++) begin
      token_corrected[check] = core_decision_token_i.outcome[check]
                               ^ (^(token_outcome_map[check] & token_correction));
    end
  end

  assign token_checks_pass = ((token_corrected & token_check_mask) == '0);
  assign token_osd_limits_pass = token_osd_accept
                                 && (core_decision_token_i.confidence >= token_osd_threshold)
                                 && (core_decision_token_i.osd_cost <= token_osd_cost_limit);

  // erasure limit and histogram bin
  assign token_over_limit = (core_decision_token_i.erased > token_erasure_limit);
  assign token_limit_reject = token_decoded && token_over_limit;
  assign token_erased_scaled = core_decision_token_i.erased >> token_erasure_bin_shift;
  assign token_erased_bin = (token_erased_scaled >= ERASED_W'(ERASED_HIST_BINS - 1))
                            ? ERASED_BIN_W'(ERASED_HIST_BINS - 1)
                            : token_erased_scaled[ERASED_BIN_W-1:0];

  always_comb begin
    fifo_push_entry = '0;
    fifo_push_entry.beat.tag = core_decision_token_i.tag;
    fifo_push_entry.beat.status = core_decision_token_i.status;
    fifo_push_entry.beat.corrected = token_corrected;
    if (token_decoded) begin
      fifo_push_entry.beat.converged = core_decision_token_i.converged;
      fifo_push_entry.beat.iterations = 6'(core_decision_token_i.iterations);
      fifo_push_entry.beat.confidence = core_decision_token_i.confidence;
      fifo_push_entry.beat.correction = token_correction;
      fifo_push_entry.beat.osd = core_decision_token_i.osd;
      fifo_push_entry.beat.erased = (core_decision_token_i.erased != '0);
      fifo_push_entry.hist_eligible = core_decision_token_i.converged && token_checks_pass
                                      && !token_limit_reject;
      fifo_push_entry.osd_hist_eligible = core_decision_token_i.osd && token_checks_pass
                                          && !token_limit_reject;
      fifo_push_entry.osd_cost = core_decision_token_i.osd_cost;
      fifo_push_entry.limit_reject = token_limit_reject;
      fifo_push_entry.erased_hist_eligible = token_checks_pass;
      fifo_push_entry.erased_bin = token_erased_bin;
      if (token_limit_reject) begin
        fifo_push_entry.beat.accept = 1'b0;
      end else if (core_decision_token_i.converged) begin
        fifo_push_entry.beat.accept = token_checks_pass
                                      && (core_decision_token_i.confidence >= token_threshold);
      end else begin
        fifo_push_entry.beat.accept = core_decision_token_i.osd && token_checks_pass
                                      && token_osd_limits_pass;
      end
    end
  end

  // token handshake
  assign decision_core_token_ready_o = fifo_push_ready;
  assign token_take = core_decision_token_valid_i && fifo_push_ready;

  always_comb begin
    decision_store_release_o = '0;
    decision_store_release_o.valid = token_take;
    decision_store_release_o.bank = core_decision_token_i.bank;
  end

  // output queue
  imb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(core_decision_token_valid_i),
      .push_ready_o(fifo_push_ready),
      .push_data_i (fifo_push_entry),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (m_axis_tready_i),
      .pop_data_o  (fifo_pop_entry),
      .count_o     (fifo_count),
      .full_o      (fifo_full)
  );

  assign m_axis_tvalid_o = fifo_pop_valid;
  assign m_axis_tdata_o = fifo_pop_valid ? AXIS_DATA_W'(fifo_pop_entry.beat) : '0;
  assign m_axis_tlast_o = 1'b1;
  assign axis_take = fifo_pop_valid && m_axis_tready_i;

  always_comb begin
    decision_stats_event_o = '0;
    decision_stats_event_o.valid = axis_take;
    if (fifo_pop_valid) begin
      decision_stats_event_o.hist_eligible = fifo_pop_entry.hist_eligible;
      decision_stats_event_o.osd_hist_eligible = fifo_pop_entry.osd_hist_eligible;
      decision_stats_event_o.osd_cost = fifo_pop_entry.osd_cost;
      decision_stats_event_o.erased_hist_eligible = fifo_pop_entry.erased_hist_eligible;
      decision_stats_event_o.limit_reject = fifo_pop_entry.limit_reject;
      decision_stats_event_o.erased_bin = fifo_pop_entry.erased_bin;
      decision_stats_event_o.beat = fifo_pop_entry.beat;
    end
  end

  // deadline counters, one per window
  for (genvar window = 0; window < WINDOWS; window++) begin : g_deadline
    logic close_hit;
    logic release_hit;
    logic count_enable;

    assign close_hit = ingest_decision_close_i.valid
                       && (ingest_decision_close_i.window == WIN_W'(window));
    assign release_hit = token_take && (core_decision_token_i.window == WIN_W'(window));
    assign count_enable = deadline_running_q[window] && !fifo_full
                          && (deadline_count_q[window] != '1);

    // a close in the release cycle belongs to the next job, so it wins
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deadline_running_q[window] <= 1'b0;
        deadline_bank_q[window] <= 1'b0;
        deadline_count_q[window] <= '0;
      end else begin
        if (close_hit) begin
          deadline_running_q[window] <= 1'b1;
          deadline_bank_q[window] <= ingest_decision_close_i.bank;
          deadline_count_q[window] <= '0;
        end else if (release_hit) begin
          deadline_running_q[window] <= 1'b0;
          deadline_count_q[window]   <= '0;
        end else if (count_enable) begin
          deadline_count_q[window] <= deadline_count_q[window] + 1'b1;
        end
      end
    end

    assign deadline_expired[window] = deadline_running_q[window]
        && (deadline_count_q[window] >= store_cfg_i[deadline_bank_q[window]].deadline);
  end

  assign decision_core_expired_o = deadline_expired;

endmodule
