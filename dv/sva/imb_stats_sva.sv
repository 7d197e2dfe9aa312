module imb_stats_sva
  import imb_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input stats_event_t                              decision_stats_event_i,
    input ingest_event_t                             ingest_stats_event_i,
    input logic                                      regfile_stats_snapshot_i,
    input logic                                      regfile_stats_clear_i,
    input stats_snapshot_t                           stats_regfile_snapshot_o,
    input logic            [STAT_COUNTERS-1:0][31:0] live_count_q,
    input logic            [    HIST_BINS-1:0][31:0] live_hist_q
);

  localparam int unsigned SUM_W = 32 + $clog2(HIST_BINS) + 1;

  logic [SUM_W-1:0] hist_sum;
  logic [SUM_W-1:0] error_sum;
  logic             decisions_saturated;

  always_comb begin
    hist_sum = '0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      hist_sum = hist_sum + SUM_W'(live_hist_q[bin]);
    end
  end

  assign error_sum = SUM_W'(live_count_q[3]) + SUM_W'(live_count_q[4]);
  assign decisions_saturated = (live_count_q[0] == '1);

  // snapshot
  a_snapshot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !regfile_stats_snapshot_i |=> $stable(
      stats_regfile_snapshot_o
  ));

  a_snapshot_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_snapshot_i
    |=> (stats_regfile_snapshot_o.decisions == $past(
      live_count_q[0]
  )) && (stats_regfile_snapshot_o.accepts == $past(
      live_count_q[1]
  )) && (stats_regfile_snapshot_o.converged == $past(
      live_count_q[2]
  )) && (stats_regfile_snapshot_o.frame_errors == $past(
      live_count_q[3]
  )) && (stats_regfile_snapshot_o.timeouts == $past(
      live_count_q[4]
  )) && (stats_regfile_snapshot_o.tag_gaps == $past(
      live_count_q[5]
  )) && (stats_regfile_snapshot_o.hist == $past(
      live_hist_q
  )));

  // clear
  a_clear_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_clear_i |=> (live_count_q == '0) && (live_hist_q == '0));

  // counting
  for (genvar index = 0; index < STAT_COUNTERS; index++) begin : g_count
    a_count_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !regfile_stats_clear_i
      |=> (live_count_q[index] == $past(
        live_count_q[index]
    )) || (live_count_q[index] == $past(
        live_count_q[index]
    ) + 1'b1));

    a_count_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !regfile_stats_clear_i && (live_count_q[index] == '1) |=> live_count_q[index] == '1);
  end

  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_hist
    a_hist_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !regfile_stats_clear_i
      |=> (live_hist_q[bin] == $past(
        live_hist_q[bin]
    )) || (live_hist_q[bin] == $past(
        live_hist_q[bin]
    ) + 1'b1));

    a_hist_bin :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !regfile_stats_clear_i && (live_hist_q[bin] != '1)
      && decision_stats_event_i.valid && decision_stats_event_i.hist_eligible
      && (decision_stats_event_i.beat.confidence[CONF_W-1:CONF_W-4] == 4'(bin))
      |=> live_hist_q[bin] == $past(
        live_hist_q[bin]
    ) + 1'b1);
  end

  a_decision_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_stats_event_i.valid && !regfile_stats_clear_i && !decisions_saturated
    |=> live_count_q[0] == $past(
      live_count_q[0]
  ) + 1'b1);

  a_tag_gap_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_stats_event_i.tag_gap && !regfile_stats_clear_i && (live_count_q[5] != '1)
    |=> live_count_q[5] == $past(
      live_count_q[5]
  ) + 1'b1);

  // counter invariants below saturation
  a_accepts_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_count_q[1] <= live_count_q[0]);

  a_converged_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_count_q[2] <= live_count_q[0]);

  a_errors_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decisions_saturated |-> error_sum <= SUM_W'(live_count_q[0]));

  a_hist_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !decisions_saturated |-> hist_sum <= SUM_W'(live_count_q[2]));

  c_snapshot_and_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_snapshot_i && regfile_stats_clear_i && (live_count_q[0] != '0));

  c_clear_drops_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_stats_clear_i && decision_stats_event_i.valid);

endmodule
