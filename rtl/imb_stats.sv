module imb_stats
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input stats_event_t decision_stats_event_i,
    // only the tag gap and the overrun of the ingest event are counted here
    /* verilator lint_off UNUSEDSIGNAL */
    input ingest_event_t ingest_stats_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic core_stats_window_i,
    input osd_event_t core_stats_osd_i,

    input  logic            regfile_stats_snapshot_i,
    input  logic            regfile_stats_clear_i,
    output stats_snapshot_t stats_regfile_snapshot_o
);

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned HIST_SHIFT = CONF_W - $clog2(HIST_BINS);
  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned COST_BIN_SHIFT = 4;

  typedef enum int unsigned {
    COUNT_DECISIONS = 0,
    COUNT_ACCEPTS = 1,
    COUNT_CONVERGED = 2,
    COUNT_FRAME_ERRORS = 3,
    COUNT_TIMEOUTS = 4,
    COUNT_TAG_GAPS = 5,
    COUNT_WINDOWS = 6,
    COUNT_OVERRUNS = 7,
    COUNT_OSD_RUNS = 8,
    COUNT_OSD_SOLVED = 9,
    COUNT_OSD_ACCEPTS = 10,
    COUNT_ERASED = 11,
    COUNT_ERASED_ACCEPTS = 12,
    COUNT_LIMIT_REJECTS = 13
  } counter_e;

  localparam int unsigned COUNTERS = COUNT_LIMIT_REJECTS + 1;
  localparam int unsigned DECISION_COUNTERS = COUNT_TIMEOUTS + 1;

  typedef logic [COUNTER_W-1:0] counter_t;

  counter_t        [         COUNTERS-1:0] live_count_q;
  counter_t        [        HIST_BINS-1:0] live_hist_q;
  counter_t        [        HIST_BINS-1:0] live_osd_conf_hist_q;
  counter_t        [        HIST_BINS-1:0] live_osd_cost_hist_q;
  counter_t        [ ERASED_HIST_BINS-1:0] live_erased_hist_q;
  logic                                    erased_increment;
  logic                                    erased_increment_q;
  logic                                    erased_accept_increment;
  logic                                    erased_accept_increment_q;
  logic                                    limit_reject_increment;
  logic                                    limit_reject_increment_q;
  logic            [ ERASED_HIST_BINS-1:0] erased_hit;
  logic            [ ERASED_HIST_BINS-1:0] erased_hist_increment_q;
  counter_t        [ ERASED_HIST_BINS-1:0] erased_hist_next;
  logic            [ ERASED_HIST_BINS-1:0] erased_hist_full;
  logic                                    osd_accept_increment;
  logic                                    osd_accept_increment_q;
  logic            [        HIST_BINS-1:0] osd_conf_hit;
  logic            [        HIST_BINS-1:0] osd_cost_hit;
  logic            [        HIST_BINS-1:0] osd_conf_increment_q;
  logic            [        HIST_BINS-1:0] osd_cost_increment_q;
  logic            [            BIN_W-1:0] osd_cost_bin;
  counter_t        [        HIST_BINS-1:0] osd_conf_next;
  logic            [        HIST_BINS-1:0] osd_conf_full;
  counter_t        [        HIST_BINS-1:0] osd_cost_next;
  logic            [        HIST_BINS-1:0] osd_cost_full;
  logic            [DECISION_COUNTERS-1:0] decision_increment;
  logic            [DECISION_COUNTERS-1:0] decision_increment_q;
  logic            [         COUNTERS-1:0] count_increment;
  logic            [        HIST_BINS-1:0] hist_increment;
  logic            [        HIST_BINS-1:0] hist_increment_q;
  logic            [        HIST_BINS-1:0] hist_hit;
  logic            [$clog2(HIST_BINS)-1:0] event_bin;
  counter_t        [         COUNTERS-1:0] count_next;
  logic            [         COUNTERS-1:0] count_full;
  counter_t        [        HIST_BINS-1:0] hist_next;
  logic            [        HIST_BINS-1:0] hist_full;
  stats_snapshot_t                         snapshot_q;

  // decision leaving on m_axis
  always_comb begin
    decision_increment = '0;
    decision_increment[COUNT_DECISIONS] = decision_stats_event_i.valid;
    decision_increment[COUNT_ACCEPTS] = decision_stats_event_i.valid
                                        && decision_stats_event_i.beat.accept;
    decision_increment[COUNT_CONVERGED] = decision_stats_event_i.valid
                                          && decision_stats_event_i.beat.converged;
    decision_increment[COUNT_FRAME_ERRORS] = decision_stats_event_i.valid
        && (decision_stats_event_i.beat.status == STATUS_FRAME_ERROR);
    decision_increment[COUNT_TIMEOUTS] = decision_stats_event_i.valid
        && (decision_stats_event_i.beat.status == STATUS_TIMEOUT);
  end

  assign osd_accept_increment = decision_stats_event_i.valid && decision_stats_event_i.beat.accept
                                && !decision_stats_event_i.beat.converged;

  // erased, erased accept and limit-reject counters
  assign erased_increment = decision_stats_event_i.valid && decision_stats_event_i.beat.erased;
  assign erased_accept_increment = erased_increment && decision_stats_event_i.beat.accept;
  assign limit_reject_increment = decision_stats_event_i.valid
                                  && decision_stats_event_i.limit_reject;

  assign event_bin = decision_stats_event_i.beat.confidence[CONF_W-1:HIST_SHIFT];

  // costs of 256 and more share the last bin
  assign osd_cost_bin = (decision_stats_event_i.osd_cost[OSD_COST_W-1:COST_BIN_SHIFT+BIN_W] != '0)
                        ? '1 : decision_stats_event_i.osd_cost[COST_BIN_SHIFT+:BIN_W];

  // The bin comes from the beat at the head of the output queue, which is
  // known before the handshake, so the handshake only gates the increment.
  always_comb begin
    hist_hit = '0;
    hist_hit[event_bin] = decision_stats_event_i.hist_eligible;
  end

  assign hist_increment = hist_hit & {HIST_BINS{decision_stats_event_i.valid}};

  always_comb begin
    osd_conf_hit = '0;
    osd_cost_hit = '0;
    osd_conf_hit[event_bin] = decision_stats_event_i.valid
                              && decision_stats_event_i.osd_hist_eligible;
    osd_cost_hit[osd_cost_bin] = decision_stats_event_i.valid
                                 && decision_stats_event_i.osd_hist_eligible;
  end

  always_comb begin
    erased_hit = '0;
    erased_hit[decision_stats_event_i.erased_bin] = decision_stats_event_i.valid
        && decision_stats_event_i.erased_hist_eligible;
  end

  // The decoded decision event is registered before it enables a counter, to keep
  // m_axis_tready_i off the counter enables. A decision counts one cycle after it leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_increment_q <= '0;
      hist_increment_q <= '0;
      osd_accept_increment_q <= 1'b0;
      osd_conf_increment_q <= '0;
      osd_cost_increment_q <= '0;
      erased_increment_q <= 1'b0;
      erased_accept_increment_q <= 1'b0;
      limit_reject_increment_q <= 1'b0;
      erased_hist_increment_q <= '0;
    end else begin
      decision_increment_q <= decision_increment;
      hist_increment_q <= hist_increment;
      osd_accept_increment_q <= osd_accept_increment;
      osd_conf_increment_q <= osd_conf_hit;
      osd_cost_increment_q <= osd_cost_hit;
      erased_increment_q <= erased_increment;
      erased_accept_increment_q <= erased_accept_increment;
      limit_reject_increment_q <= limit_reject_increment;
      erased_hist_increment_q <= erased_hit;
    end
  end

  // increments of this cycle
  always_comb begin
    count_increment = '0;
    count_increment[DECISION_COUNTERS-1:0] = decision_increment_q;
    count_increment[COUNT_TAG_GAPS] = ingest_stats_event_i.tag_gap;
    count_increment[COUNT_WINDOWS] = core_stats_window_i;
    count_increment[COUNT_OVERRUNS] = ingest_stats_event_i.overrun;
    count_increment[COUNT_OSD_RUNS] = core_stats_osd_i.run;
    count_increment[COUNT_OSD_SOLVED] = core_stats_osd_i.solved;
    count_increment[COUNT_OSD_ACCEPTS] = osd_accept_increment_q;
    count_increment[COUNT_ERASED] = erased_increment_q;
    count_increment[COUNT_ERASED_ACCEPTS] = erased_accept_increment_q;
    count_increment[COUNT_LIMIT_REJECTS] = limit_reject_increment_q;
  end

  // Next values with their carry out, which also flags saturation. The carry
  // has a reader, so the enable cannot be folded into the carry chain.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_count_next
    assign {count_full[index], count_next[index]} = {1'b0, live_count_q[index]} + 1'b1;
  end

  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_hist_next
    assign {hist_full[bin], hist_next[bin]} = {1'b0, live_hist_q[bin]} + 1'b1;
    assign {osd_conf_full[bin], osd_conf_next[bin]} = {1'b0, live_osd_conf_hist_q[bin]} + 1'b1;
    assign {osd_cost_full[bin], osd_cost_next[bin]} = {1'b0, live_osd_cost_hist_q[bin]} + 1'b1;
  end

  for (genvar bin = 0; bin < ERASED_HIST_BINS; bin++) begin : g_erased_hist_next
    assign {erased_hist_full[bin], erased_hist_next[bin]} = {1'b0, live_erased_hist_q[bin]} + 1'b1;
  end

  // live counters, saturating; a clear drops the increment of its own cycle
  for (genvar index = 0; index < COUNTERS; index++) begin : g_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_count_q[index] <= '0;
      end else if (regfile_stats_clear_i) begin
        live_count_q[index] <= '0;
      end else if (count_increment[index] && !count_full[index]) begin
        live_count_q[index] <= count_next[index];
      end
    end
  end

  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_hist
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_hist_q[bin] <= '0;
      end else if (regfile_stats_clear_i) begin
        live_hist_q[bin] <= '0;
      end else if (hist_increment_q[bin] && !hist_full[bin]) begin
        live_hist_q[bin] <= hist_next[bin];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_osd_conf_hist_q[bin] <= '0;
      end else if (regfile_stats_clear_i) begin
        live_osd_conf_hist_q[bin] <= '0;
      end else if (osd_conf_increment_q[bin] && !osd_conf_full[bin]) begin
        live_osd_conf_hist_q[bin] <= osd_conf_next[bin];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_osd_cost_hist_q[bin] <= '0;
      end else if (regfile_stats_clear_i) begin
        live_osd_cost_hist_q[bin] <= '0;
      end else if (osd_cost_increment_q[bin] && !osd_cost_full[bin]) begin
        live_osd_cost_hist_q[bin] <= osd_cost_next[bin];
      end
    end
  end

  for (genvar bin = 0; bin < ERASED_HIST_BINS; bin++) begin : g_erased_hist
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_erased_hist_q[bin] <= '0;
      end else if (regfile_stats_clear_i) begin
        live_erased_hist_q[bin] <= '0;
      end else if (erased_hist_increment_q[bin] && !erased_hist_full[bin]) begin
        live_erased_hist_q[bin] <= erased_hist_next[bin];
      end
    end
  end

  // snapshot takes the values held before this cycle's increment or clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (regfile_stats_snapshot_i) begin
      snapshot_q.decisions <= live_count_q[COUNT_DECISIONS];
      snapshot_q.accepts <= live_count_q[COUNT_ACCEPTS];
      snapshot_q.converged <= live_count_q[COUNT_CONVERGED];
      snapshot_q.frame_errors <= live_count_q[COUNT_FRAME_ERRORS];
      snapshot_q.timeouts <= live_count_q[COUNT_TIMEOUTS];
      snapshot_q.tag_gaps <= live_count_q[COUNT_TAG_GAPS];
      snapshot_q.windows <= live_count_q[COUNT_WINDOWS];
      snapshot_q.overruns <= live_count_q[COUNT_OVERRUNS];
      snapshot_q.hist <= live_hist_q;
      snapshot_q.osd_runs <= live_count_q[COUNT_OSD_RUNS];
      snapshot_q.osd_solved <= live_count_q[COUNT_OSD_SOLVED];
      snapshot_q.osd_accepts <= live_count_q[COUNT_OSD_ACCEPTS];
      snapshot_q.osd_conf_hist <= live_osd_conf_hist_q;
      snapshot_q.osd_cost_hist <= live_osd_cost_hist_q;
      snapshot_q.erased_decisions <= live_count_q[COUNT_ERASED];
      snapshot_q.erased_accepts <= live_count_q[COUNT_ERASED_ACCEPTS];
      snapshot_q.limit_rejects <= live_count_q[COUNT_LIMIT_REJECTS];
      snapshot_q.erased_hist <= live_erased_hist_q;
    end
  end

  assign stats_regfile_snapshot_o = snapshot_q;

endmodule
