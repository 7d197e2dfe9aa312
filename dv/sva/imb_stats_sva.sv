module imb_stats_sva
  import imb_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input stats_event_t                                 decision_stats_event_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input ingest_event_t                                ingest_stats_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         core_stats_window_i,
    input osd_event_t                                   core_stats_osd_i,
    input logic                                         regfile_stats_snapshot_i,
    input logic                                         regfile_stats_clear_i,
    input stats_snapshot_t                              stats_regfile_snapshot_o,
    input logic            [   STAT_COUNTERS+7:0][31:0] live_count_q,
    input logic            [       HIST_BINS-1:0][31:0] live_hist_q,
    input logic            [       HIST_BINS-1:0][31:0] live_osd_conf_hist_q,
    input logic            [       HIST_BINS-1:0][31:0] live_osd_cost_hist_q,
    input logic            [ERASED_HIST_BINS-1:0][31:0] live_erased_hist_q
);

  localparam int unsigned COUNTERS = STAT_COUNTERS + 8;
  localparam int unsigned SUM_W = 32 + $clog2(HIST_BINS) + 1;

  // counter order of the live counters
  localparam int unsigned DECISIONS = 0;
  localparam int unsigned ACCEPTS = 1;
  localparam int unsigned CONVERGED = 2;
  localparam int unsigned FRAME_ERRORS = 3;
  localparam int unsigned TIMEOUTS = 4;
  localparam int unsigned TAG_GAPS = 5;
  localparam int unsigned DECODED_WINDOWS = 6;
  localparam int unsigned OVERRUNS = 7;
  localparam int unsigned OSD_RUNS = 8;
  localparam int unsigned OSD_SOLVED = 9;
  localparam int unsigned OSD_ACCEPTS = 10;
  localparam int unsigned ERASED = 11;
  localparam int unsigned ERASED_ACCEPTS = 12;
  localparam int unsigned LIMIT_REJECTS = 13;

  logic [SUM_W-1:0] hist_sum;
  logic [SUM_W-1:0] osd_conf_sum;
  logic [SUM_W-1:0] osd_cost_sum;
  logic [SUM_W-1:0] erased_sum;
  logic [2:0] erasure_left_q;
  logic [ERASED_HIST_BINS-1:0] erased_bin_left_q;
  logic [ERASED_HIST_BINS-1:0] previous_erased_bin_q;
  logic [ERASED_HIST_BINS-1:0][31:0] previous_erased_hist_q;
  logic osd_accept_left_q;
  logic [HIST_BINS-1:0] osd_conf_left_q;
  logic [HIST_BINS-1:0] osd_cost_left_q;
  logic [HIST_BINS-1:0] previous_osd_conf_bin_q;
  logic [HIST_BINS-1:0] previous_osd_cost_bin_q;
  logic [HIST_BINS-1:0][31:0] previous_osd_conf_q;
  logic [HIST_BINS-1:0][31:0] previous_osd_cost_q;
  int unsigned osd_cost_bin;
  logic [SUM_W-1:0] error_sum;
  logic decisions_saturated;
  logic [COUNTERS-1:0][31:0] previous_count_q;
  logic [HIST_BINS-1:0][31:0] previous_hist_q;
  logic previous_clear_q;
  logic previous_snapshot_q;
  logic [COUNTERS-1:0] event_increment;
  logic [COUNTERS-1:0] previous_increment_q;
  logic [HIST_BINS-1:0] previous_bin_q;
  logic [TIMEOUTS:0] decision_left_q;
  logic [HIST_BINS-1:0] bin_left_q;
  stats_snapshot_t previous_output_q;

  always_comb begin
    hist_sum = '0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      hist_sum = hist_sum + SUM_W'(live_hist_q[bin]);
    end
  end

  always_comb begin
    osd_conf_sum = '0;
    osd_cost_sum = '0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      osd_conf_sum = osd_conf_sum + SUM_W'(live_osd_conf_hist_q[bin]);
      osd_cost_sum = osd_cost_sum + SUM_W'(live_osd_cost_hist_q[bin]);
    end
  end

  always_comb begin
    erased_sum = '0;
    for (int bin = 0; bin < ERASED_HIST_BINS; bin++) begin
      erased_sum = erased_sum + SUM_W'(live_erased_hist_q[bin]);
    end
  end

  assign osd_cost_bin = (int'(decision_stats_event_i.osd_cost) / 16 > 15)
                        ? 15 : int'(decision_stats_event_i.osd_cost) / 16;

  assign error_sum = SUM_W'(live_count_q[FRAME_ERRORS]) + SUM_W'(live_count_q[TIMEOUTS]);
  assign decisions_saturated = (live_count_q[DECISIONS] == '1);

  // A decision counts in the cycle after it leaves, other events in their own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_left_q <= '0;
      bin_left_q <= '0;
      osd_accept_left_q <= 1'b0;
      osd_conf_left_q <= '0;
      osd_cost_left_q <= '0;
      erasure_left_q <= '0;
      erased_bin_left_q <= '0;
    end else begin
      decision_left_q <= '0;
      bin_left_q <= '0;
      osd_accept_left_q <= 1'b0;
      osd_conf_left_q <= '0;
      osd_cost_left_q <= '0;
      erasure_left_q <= '0;
      erased_bin_left_q <= '0;
      if (decision_stats_event_i.valid) begin
        erasure_left_q[0] <= decision_stats_event_i.beat.erased;
        erasure_left_q[1] <= decision_stats_event_i.beat.erased
                             && decision_stats_event_i.beat.accept;
        erasure_left_q[2] <= decision_stats_event_i.limit_reject;
        if (decision_stats_event_i.erased_hist_eligible) begin
          erased_bin_left_q[decision_stats_event_i.erased_bin] <= 1'b1;
        end
        osd_accept_left_q <= decision_stats_event_i.beat.accept
                             && !decision_stats_event_i.beat.converged;
        if (decision_stats_event_i.osd_hist_eligible) begin
          osd_conf_left_q[decision_stats_event_i.beat.confidence[CONF_W-1:CONF_W-4]] <= 1'b1;
          osd_cost_left_q[osd_cost_bin] <= 1'b1;
        end
        decision_left_q[DECISIONS] <= 1'b1;
        decision_left_q[ACCEPTS] <= decision_stats_event_i.beat.accept;
        decision_left_q[CONVERGED] <= decision_stats_event_i.beat.converged;
        decision_left_q[FRAME_ERRORS] <= (decision_stats_event_i.beat.status == 2'd1);
        decision_left_q[TIMEOUTS] <= (decision_stats_event_i.beat.status == 2'd2);
        if (decision_stats_event_i.hist_eligible) begin
          bin_left_q[decision_stats_event_i.beat.confidence[CONF_W-1:CONF_W-4]] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    event_increment = '0;
    event_increment[TIMEOUTS:DECISIONS] = decision_left_q;
    event_increment[TAG_GAPS] = ingest_stats_event_i.tag_gap;
    event_increment[DECODED_WINDOWS] = core_stats_window_i;
    event_increment[OVERRUNS] = ingest_stats_event_i.overrun;
    event_increment[OSD_RUNS] = core_stats_osd_i.run;
    event_increment[OSD_SOLVED] = core_stats_osd_i.solved;
    event_increment[OSD_ACCEPTS] = osd_accept_left_q;
    event_increment[ERASED] = erasure_left_q[0];
    event_increment[ERASED_ACCEPTS] = erasure_left_q[1];
    event_increment[LIMIT_REJECTS] = erasure_left_q[2];
  end

  // values of the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_count_q <= '0;
      previous_hist_q <= '0;
      previous_clear_q <= 1'b0;
      previous_snapshot_q <= 1'b0;
      previous_increment_q <= '0;
      previous_bin_q <= '0;
      previous_output_q <= '0;
      previous_osd_conf_q <= '0;
      previous_osd_cost_q <= '0;
      previous_osd_conf_bin_q <= '0;
      previous_osd_cost_bin_q <= '0;
      previous_erased_hist_q <= '0;
      previous_erased_bin_q <= '0;
    end else begin
      previous_erased_hist_q <= live_erased_hist_q;
      previous_erased_bin_q <= erased_bin_left_q;
      previous_osd_conf_q <= live_osd_conf_hist_q;
      previous_osd_cost_q <= live_osd_cost_hist_q;
      previous_osd_conf_bin_q <= osd_conf_left_q;
      previous_osd_cost_bin_q <= osd_cost_left_q;
      previous_output_q <= stats_regfile_snapshot_o;
      previous_count_q <= live_count_q;
      previous_hist_q <= live_hist_q;
      previous_clear_q <= regfile_stats_clear_i;
      previous_snapshot_q <= regfile_stats_snapshot_i;
      previous_increment_q <= event_increment;
      previous_bin_q <= bin_left_q;
    end
  end

  // snapshot
  a_snapshot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !previous_snapshot_q |-> (stats_regfile_snapshot_o == previous_output_q));

  a_snapshot_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    previous_snapshot_q
    |-> (stats_regfile_snapshot_o.decisions == previous_count_q[DECISIONS])
        && (stats_regfile_snapshot_o.accepts == previous_count_q[ACCEPTS])
        && (stats_regfile_snapshot_o.converged == previous_count_q[CONVERGED])
        && (stats_regfile_snapshot_o.frame_errors == previous_count_q[FRAME_ERRORS])
        && (stats_regfile_snapshot_o.timeouts == previous_count_q[TIMEOUTS])
        && (stats_regfile_snapshot_o.tag_gaps == previous_count_q[TAG_GAPS])
        && (stats_regfile_snapshot_o.windows == previous_count_q[DECODED_WINDOWS])
        && (stats_regfile_snapshot_o.overruns == previous_count_q[OVERRUNS])
        && (stats_regfile_snapshot_o.hist == previous_hist_q)
        && (stats_regfile_snapshot_o.osd_runs == previous_count_q[OSD_RUNS])
        && (stats_regfile_snapshot_o.osd_solved == previous_count_q[OSD_SOLVED])
        && (stats_regfile_snapshot_o.osd_accepts == previous_count_q[OSD_ACCEPTS])
        && (stats_regfile_snapshot_o.osd_conf_hist == previous_osd_conf_q)
        && (stats_regfile_snapshot_o.osd_cost_hist == previous_osd_cost_q)
        && (stats_regfile_snapshot_o.erased_decisions == previous_count_q[ERASED])
        && (stats_regfile_snapshot_o.erased_accepts == previous_count_q[ERASED_ACCEPTS])
        && (stats_regfile_snapshot_o.limit_rejects == previous_count_q[LIMIT_REJECTS])
        && (stats_regfile_snapshot_o.erased_hist == previous_erased_hist_q));

  // clear
  a_clear_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    previous_clear_q |-> (live_count_q == '0) && (live_hist_q == '0)
                         && (live_osd_conf_hist_q == '0) && (live_osd_cost_hist_q == '0)
                         && (live_erased_hist_q == '0));

  // counting
  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    a_count_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !previous_clear_q
      |-> (live_count_q[index] == previous_count_q[index]
          + 32'(previous_increment_q[index] && (previous_count_q[index] != '1))));
  end

  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_hist
    a_hist_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !previous_clear_q
      |-> (live_hist_q[bin] == previous_hist_q[bin]
          + 32'(previous_bin_q[bin] && (previous_hist_q[bin] != '1))));

    a_osd_conf_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !previous_clear_q
      |-> (live_osd_conf_hist_q[bin] == previous_osd_conf_q[bin]
          + 32'(previous_osd_conf_bin_q[bin] && (previous_osd_conf_q[bin] != '1))));

    a_osd_cost_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !previous_clear_q
      |-> (live_osd_cost_hist_q[bin] == previous_osd_cost_q[bin]
          + 32'(previous_osd_cost_bin_q[bin] && (previous_osd_cost_q[bin] != '1))));
  end

  for (genvar bin = 0; bin < ERASED_HIST_BINS; bin++) begin : g_erased_hist
    a_erased_hist_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !previous_clear_q
      |-> (live_erased_hist_q[bin] == previous_erased_hist_q[bin]
          + 32'(previous_erased_bin_q[bin] && (previous_erased_hist_q[bin] != '1))));
  end

  // counter invariants below saturation
  a_accepts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_count_q[ACCEPTS] <= live_count_q[DECISIONS]);

  a_converged_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_count_q[CONVERGED] <= live_count_q[DECISIONS]);

  a_errors_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decisions_saturated |-> error_sum <= SUM_W'(live_count_q[DECISIONS]));

  a_hist_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decisions_saturated |-> hist_sum <= SUM_W'(live_count_q[CONVERGED]));

  // a solved pass is always a run as well
  a_osd_solved_is_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_stats_osd_i.solved |-> core_stats_osd_i.run);

  a_osd_solved_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_count_q[OSD_SOLVED] <= live_count_q[OSD_RUNS]);

  a_osd_accepts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_count_q[OSD_ACCEPTS] <= live_count_q[ACCEPTS]);

  a_osd_hists_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decisions_saturated |-> (osd_conf_sum <= SUM_W'(live_count_q[DECISIONS]))
                             && (osd_cost_sum == osd_conf_sum));

  a_erased_accepts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (live_count_q[ERASED_ACCEPTS] <= live_count_q[ERASED])
    && (live_count_q[ERASED_ACCEPTS] <= live_count_q[ACCEPTS]));

  a_erasure_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decisions_saturated |-> (live_count_q[ERASED] <= live_count_q[DECISIONS])
                             && (live_count_q[LIMIT_REJECTS] <= live_count_q[DECISIONS])
                             && (erased_sum <= SUM_W'(live_count_q[DECISIONS])));

  c_limit_reject_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) erasure_left_q[2]);

  c_erased_accept_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) erasure_left_q[1]);

  c_erased_last_bin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) erased_bin_left_q[ERASED_HIST_BINS-1]);

  c_osd_run_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_stats_osd_i.run);

  c_osd_solved_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_stats_osd_i.solved);

  c_osd_accept_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) osd_accept_left_q);

  c_osd_cost_last_bin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) osd_cost_left_q[HIST_BINS-1]);

  c_snapshot_and_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_snapshot_i && regfile_stats_clear_i && (live_count_q[DECISIONS] != '0));

  c_clear_drops_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_clear_i && decision_left_q[DECISIONS]);

  c_clear_keeps_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_clear_i && decision_stats_event_i.valid);

  c_snapshot_misses_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_snapshot_i && decision_left_q[DECISIONS]);

  c_window_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) core_stats_window_i);

  c_overrun_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingest_stats_event_i.overrun);

endmodule
