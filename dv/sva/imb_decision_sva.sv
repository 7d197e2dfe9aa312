module imb_decision_sva
  import imb_pkg::*;
#(
    parameter int unsigned FIFO_COUNT_W = $clog2(OUT_FIFO_DEPTH + 1),
    parameter int unsigned BEAT_W = $bits(decision_beat_t),
    parameter int unsigned ERASED_BIN_W = $clog2(ERASED_HIST_BINS),
    parameter int unsigned ENTRY_W = BEAT_W + 2 + OSD_COST_W + 2 + ERASED_BIN_W
) (
    input logic clk_i,
    input logic rst_ni,
    input bank_cfg_array_t store_cfg_i,
    input core_token_t core_decision_token_i,
    input logic core_decision_token_valid_i,
    input logic decision_core_token_ready_o,
    input close_event_t ingest_decision_close_i,
    input bank_event_t decision_store_release_o,
    input logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    input logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    input logic m_axis_tlast_o,
    input stats_event_t decision_stats_event_o,
    input logic fifo_full,
    input logic [FIFO_COUNT_W-1:0] fifo_count,
    input logic token_take,
    input logic [ENTRY_W-1:0] fifo_push_entry,
    input logic [WINDOWS-1:0] deadline_running_q,
    input logic [WINDOWS-1:0] deadline_bank_q,
    input logic [WINDOWS-1:0][CYCLES_W-1:0] deadline_count_q,
    input logic [WINDOWS-1:0] deadline_expired
);

  decision_beat_t axis_beat;
  decision_beat_t push_beat;
  logic push_eligible;
  logic push_osd_eligible;
  logic [OSD_COST_W-1:0] push_osd_cost;
  logic push_limit_reject;
  logic push_erased_eligible;
  logic [ERASED_BIN_W-1:0] push_erased_bin;
  logic token_over_limit;
  logic token_accept_without_limit;
  osd_cfg_t token_osd_cfg;
  logic token_checks_pass;
  logic token_osd_accept;
  logic token_decoded;
  logic [ERASED_BIN_SHIFT_W-1:0] token_bin_shift;
  logic token_waiting;
  logic axis_take;
  logic axis_waiting;
  logic [WINDOWS-1:0] window_close;
  logic [WINDOWS-1:0] window_release;
  logic [WINDOWS-1:0][CYCLES_W-1:0] window_deadline;

  // values of the previous cycle
  core_token_t previous_token_q;
  logic previous_token_waiting_q;
  logic [AXIS_DATA_W-1:0] previous_axis_data_q;
  logic previous_axis_waiting_q;
  logic [FIFO_COUNT_W-1:0] previous_fifo_count_q;
  logic previous_push_only_q;
  logic previous_fifo_full_q;
  logic [WINDOWS-1:0] previous_running_q;
  logic [WINDOWS-1:0] previous_expired_q;
  logic [WINDOWS-1:0] previous_close_q;
  logic [WINDOWS-1:0] previous_release_q;
  logic [WINDOWS-1:0][CYCLES_W-1:0] previous_count_q;
  logic [WINDOWS-1:0][CYCLES_W-1:0] previous_deadline_q;

  assign axis_beat = decision_beat_t'(m_axis_tdata_o);
  assign push_beat = decision_beat_t'(fifo_push_entry[BEAT_W-1:0]);
  assign push_eligible = fifo_push_entry[BEAT_W];
  assign push_osd_eligible = fifo_push_entry[BEAT_W+1];
  assign push_osd_cost = fifo_push_entry[BEAT_W+2+:OSD_COST_W];
  assign push_limit_reject = fifo_push_entry[BEAT_W+2+OSD_COST_W];
  assign push_erased_eligible = fifo_push_entry[BEAT_W+3+OSD_COST_W];
  assign push_erased_bin = fifo_push_entry[BEAT_W+4+OSD_COST_W+:ERASED_BIN_W];
  assign token_osd_cfg = store_cfg_i[core_decision_token_i.bank].osd;
  assign token_checks_pass =
      ((push_beat.corrected & store_cfg_i[core_decision_token_i.bank].check_mask) == '0);
  assign token_osd_accept = core_decision_token_i.osd && token_checks_pass && token_osd_cfg.accept
                            && (core_decision_token_i.confidence >= token_osd_cfg.threshold)
                            && (core_decision_token_i.osd_cost <= token_osd_cfg.cost_limit);
  assign token_decoded = (core_decision_token_i.status == STATUS_DECODED);
  assign token_bin_shift = store_cfg_i[core_decision_token_i.bank].erasure.bin_shift;
  assign token_over_limit =
      (core_decision_token_i.erased > store_cfg_i[core_decision_token_i.bank].erasure.limit);
  assign token_accept_without_limit = token_decoded && token_checks_pass
      && (core_decision_token_i.converged
          ? (core_decision_token_i.confidence >= store_cfg_i[core_decision_token_i.bank].threshold)
          : token_osd_accept);
  assign token_waiting = core_decision_token_valid_i && !decision_core_token_ready_o;
  assign axis_take = m_axis_tvalid_o && m_axis_tready_i;
  assign axis_waiting = m_axis_tvalid_o && !m_axis_tready_i;

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      window_close[window] = ingest_decision_close_i.valid
                             && (ingest_decision_close_i.window == WIN_W'(window));
      window_release[window] = token_take && (core_decision_token_i.window == WIN_W'(window));
      window_deadline[window] = store_cfg_i[deadline_bank_q[window]].deadline;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_token_q <= '0;
      previous_token_waiting_q <= 1'b0;
      previous_axis_data_q <= '0;
      previous_axis_waiting_q <= 1'b0;
      previous_fifo_count_q <= '0;
      previous_push_only_q <= 1'b0;
      previous_fifo_full_q <= 1'b0;
      previous_running_q <= '0;
      previous_expired_q <= '0;
      previous_close_q <= '0;
      previous_release_q <= '0;
      previous_count_q <= '0;
      previous_deadline_q <= '0;
    end else begin
      previous_token_q <= core_decision_token_i;
      previous_token_waiting_q <= token_waiting;
      previous_axis_data_q <= m_axis_tdata_o;
      previous_axis_waiting_q <= axis_waiting;
      previous_fifo_count_q <= fifo_count;
      previous_push_only_q <= token_take && !axis_take;
      previous_fifo_full_q <= fifo_full;
      previous_running_q <= deadline_running_q;
      previous_expired_q <= deadline_expired;
      previous_close_q <= window_close;
      previous_release_q <= window_release;
      previous_count_q <= deadline_count_q;
      previous_deadline_q <= window_deadline;
    end
  end

  // token handshake
  a_token_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    previous_token_waiting_q
    |-> core_decision_token_valid_i && (core_decision_token_i == previous_token_q));

  a_token_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_core_token_ready_o == !fifo_full);

  a_token_status_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_i |-> (core_decision_token_i.status != job_status_e'(2'd3)));

  a_token_iterations_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_i |-> (core_decision_token_i.iterations <= ITER_W'(ITER_CAP_MAX)));

  a_release_with_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_store_release_o.valid == token_take);

  a_release_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (decision_store_release_o.bank == core_decision_token_i.bank));

  // one token per closed window
  a_token_for_open_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> deadline_running_q[core_decision_token_i.window]);

  a_token_bank_matches_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (deadline_bank_q[core_decision_token_i.window] == core_decision_token_i.bank));

  a_close_free_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_i.valid
    |-> !deadline_running_q[ingest_decision_close_i.window]
        || (token_take && (core_decision_token_i.window == ingest_decision_close_i.window)));

  // deadline levels
  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    a_expired_needs_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      deadline_expired[window] |-> deadline_running_q[window]);

    a_expired_at_deadline :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      deadline_running_q[window] |-> (deadline_expired[window]
                                      == (deadline_count_q[window] >= window_deadline[window])));

    a_expired_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_expired_q[window] && !previous_close_q[window] && !previous_release_q[window]
      |-> deadline_expired[window]);

    a_close_restarts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_close_q[window] |-> deadline_running_q[window] && (deadline_count_q[window] == '0));

    a_release_stops :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_release_q[window] && !previous_close_q[window] |-> !deadline_running_q[window]);

    a_count_held_when_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_fifo_full_q && !previous_close_q[window] && !previous_release_q[window]
      |-> (deadline_count_q[window] == previous_count_q[window]));

    a_count_advances :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_running_q[window] && !previous_fifo_full_q
      && !previous_close_q[window] && !previous_release_q[window]
      && (previous_count_q[window] != '1)
      |-> (deadline_count_q[window] == previous_count_q[window] + 1'b1));

    // the bank of a running job must keep its deadline
    a_deadline_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      deadline_running_q[window] && previous_running_q[window] && !previous_close_q[window]
      |-> (window_deadline[window] == previous_deadline_q[window]));

    c_expired_token :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_release[window] && deadline_expired[window]);

    c_expired_while_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_full && deadline_expired[window]);
  end

  // accept rule at the push
  a_eligible_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> push_eligible == (token_decoded && core_decision_token_i.converged
        && ((push_beat.corrected & store_cfg_i[core_decision_token_i.bank].check_mask) == '0)
        && !token_over_limit));

  a_osd_eligible_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (push_osd_eligible == (token_decoded && core_decision_token_i.osd
                                          && token_checks_pass && !token_over_limit))
                   && (push_osd_cost == (token_decoded ? core_decision_token_i.osd_cost : '0)));

  // a converged token is judged by the threshold alone, whatever its osd bit
  a_accept_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> push_beat.accept == (token_accept_without_limit && !token_over_limit));

  // erasure limit, erased bit and histogram bin
  a_limit_reject_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (push_limit_reject == (token_decoded && token_over_limit)));

  a_erased_bit_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (push_beat.erased == (token_decoded && (core_decision_token_i.erased != '0))));

  a_erased_eligible_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (push_erased_eligible == (token_decoded && token_checks_pass)));

  a_erased_bin_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && push_erased_eligible
    |-> (int'(push_erased_bin) == ((int'(core_decision_token_i.erased >> token_bin_shift) > ERASED_HIST_BINS - 1)
                                   ? ERASED_HIST_BINS - 1 : int'(core_decision_token_i.erased >> token_bin_shift))));

  // the limit leaves every field but accept as it was
  a_limit_keeps_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && push_limit_reject
    |-> !push_beat.accept && (push_beat.converged == core_decision_token_i.converged)
        && (push_beat.confidence == core_decision_token_i.confidence)
        && (push_beat.correction == core_decision_token_i.correction)
        && (push_beat.osd == core_decision_token_i.osd) && push_beat.erased);

  a_push_osd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (push_beat.osd == (token_decoded && core_decision_token_i.osd)));

  a_push_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (push_beat.tag == core_decision_token_i.tag)
                   && (push_beat.status == 2'(core_decision_token_i.status)));

  a_push_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    previous_push_only_q |-> (fifo_count == previous_fifo_count_q + 1'b1));

  // decision stream
  a_axis_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    previous_axis_waiting_q |-> m_axis_tvalid_o && (m_axis_tdata_o == previous_axis_data_q));

  a_axis_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tlast_o);

  a_axis_reserved_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_o |-> (axis_beat.reserved == '0) && (axis_beat.status != 2'd3)
                        && (axis_beat.iterations <= 6'(ITER_CAP_MAX)));

  a_axis_not_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_o && (axis_beat.status != 2'(STATUS_DECODED))
    |-> !axis_beat.accept && !axis_beat.converged && (axis_beat.iterations == '0)
        && (axis_beat.confidence == '0) && (axis_beat.correction == '0) && !axis_beat.osd
        && !axis_beat.erased);

  a_axis_accept_converged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_o && axis_beat.accept |-> axis_beat.converged || axis_beat.osd);

  a_stats_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_stats_event_o.valid == axis_take);

  a_stats_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axis_take |-> (decision_stats_event_o.beat == axis_beat));

  a_stats_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axis_take && decision_stats_event_o.hist_eligible
    |-> (axis_beat.status == 2'(STATUS_DECODED)) && axis_beat.converged);

  a_stats_osd_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axis_take && decision_stats_event_o.osd_hist_eligible
    |-> (axis_beat.status == 2'(STATUS_DECODED)) && axis_beat.osd);

  a_stats_erasure :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axis_take && (decision_stats_event_o.limit_reject || decision_stats_event_o.erased_hist_eligible)
    |-> (axis_beat.status == 2'(STATUS_DECODED)));

  a_stats_limit_reject :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axis_take && decision_stats_event_o.limit_reject
    |-> !axis_beat.accept && axis_beat.erased && !decision_stats_event_o.hist_eligible
        && !decision_stats_event_o.osd_hist_eligible);

  c_accept_at_threshold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && token_decoded && core_decision_token_i.converged
    && (core_decision_token_i.confidence == store_cfg_i[core_decision_token_i.bank].threshold));

  c_osd_accept_at_limits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && token_decoded && !core_decision_token_i.converged && token_osd_accept
    && (core_decision_token_i.confidence == token_osd_cfg.threshold)
    && (core_decision_token_i.osd_cost == token_osd_cfg.cost_limit));

  c_osd_reject_cost :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && token_decoded && core_decision_token_i.osd && token_checks_pass
    && token_osd_cfg.accept && (core_decision_token_i.osd_cost > token_osd_cfg.cost_limit));

  c_limit_reject :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && token_decoded && token_over_limit);

  c_limit_reject_of_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && token_over_limit && token_accept_without_limit);

  c_erased_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && push_beat.erased && push_beat.accept);

  c_output_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_full && core_decision_token_valid_i);

endmodule
