module imb_ingest_sva
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                           regfile_ingest_enable_i,
    input logic                           regfile_ingest_flush_i,
    input bank_cfg_array_t                store_cfg_i,
    input logic                           store_active_bank_i,
    input logic                           store_configured_i,
    input bank_event_t                    ingest_store_bind_o,
    input job_desc_t                      ingest_core_desc_o,
    input logic                           ingest_core_desc_valid_o,
    input logic                           core_ingest_desc_ready_i,
    input window_syndrome_t [WINDOWS-1:0] ingest_core_syndrome_o,
    input flag_words_t      [WINDOWS-1:0] ingest_core_flags_o,
    input window_event_t                  core_ingest_release_i,
    input carry_write_t                   core_ingest_carry_i,
    input close_event_t                   ingest_decision_close_o,
    input ingest_event_t                  ingest_event_o,

    // internal
    input logic                                    slice_ingest_valid,
    input logic                                    ingest_slice_ready,
    input logic       [ TUSER_W-1:0]               slice_ingest_user,
    input logic                                    slice_ingest_last,
    input logic                                    close_taken,
    input logic                                    take_beat,
    input logic                                    take_window,
    input logic       [   ROW_W-1:0]               beat_row,
    input logic                                    desc_push,
    input job_desc_t                               close_desc,
    input logic                                    gate_open,
    input logic                                    desc_push_ready,
    input logic                                    beat_bank,
    input lane_mask_t                              beat_lanes,
    input logic       [    MB_W-1:0]               beat_mb_last,
    input logic       [    MB_W-1:0]               beat_bpr_last,
    input logic                                    beat_sliding,
    input logic       [   ROW_W-1:0]               beat_restart,
    input logic       [CYCLES_W-1:0]               core_ingest_remaining_i,
    input logic       [   BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,
    input logic                                    beat_flag,
    input logic       [  FLAG_W-1:0]               beat_word,
    input logic                                    beat_flagged,
    input logic       [  FLAG_W-1:0]               beat_flag_last,
    input logic       [  FLAG_W-1:0]               beat_word_last,
    input logic       [  FLAG_W-1:0]               beat_word_restart,
    input logic       [  FLAG_W-1:0]               beat_word_commit,
    input logic                                    copy_active,
    input logic                                    copy_window_q,
    input logic       [  FLAG_W-1:0]               copy_write_q,
    input lane_mask_t                              copy_data
);

  localparam logic [ROUND_W-1:0] ROUND_LAST = '1;

  logic                       beat_taken;
  logic                       job_open_q;
  logic       [  WINDOWS-1:0] owned_q;
  logic       [  WINDOWS-1:0] queued_q;
  logic       [  WINDOWS-1:0] handed_q;
  logic                       last_push_window_q;
  logic                       push_seen_q;
  logic       [    TAG_W-1:0] last_tag_q;
  logic                       tag_seen_q;
  logic       [  ROUND_W-1:0] beat_round;
  logic       [    TAG_W-1:0] beat_tag;
  logic       [  ROUND_W-1:0] last_round_q;
  lane_mask_t                 desc_lane_valid;
  lane_mask_t                 beat_lanes_expected;
  logic       [   MB_W*2-1:0] beat_commit_rows;

  logic                       middle_push;
  logic                       claim_valid;
  logic                       claim_window;
  logic                       attempt_middle_q;
  logic                       middle_seen_q;
  logic                       last_middle_window_q;
  logic                       last_middle_bank_q;
  lane_mask_t                 carry_lane_valid;
  logic       [   MB_W*2-1:0] carry_commit_rows;
  logic                       middle_released_q;
  logic                       overrun_window_q;
  logic       [MB_W+FB_W-1:0] beat_words;
  logic       [MB_W+FB_W-1:0] beat_commit_words;
  logic       [MB_W+FB_W-1:0] close_words;

  assign beat_taken = slice_ingest_valid && ingest_slice_ready;
  assign beat_tag = slice_ingest_user[TAG_W-1:0];
  assign beat_round = slice_ingest_user[TAG_W+:ROUND_W];

  // buffer claims
  // A start takes the buffer after the one of the last descriptor, and a middle
  // hand-off takes the buffer other than its own.
  assign middle_push = desc_push && close_desc.middle;
  assign claim_valid = ingest_store_bind_o.valid || middle_push;
  assign claim_window = middle_push ? !close_desc.window : (push_seen_q && !last_push_window_q);

  // job and window bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      owned_q <= '0;
      queued_q <= '0;
      handed_q <= '0;
      last_push_window_q <= 1'b0;
      push_seen_q <= 1'b0;
      last_tag_q <= '0;
      tag_seen_q <= 1'b0;
      last_round_q <= '0;
    end else begin
      if (ingest_store_bind_o.valid || ingest_decision_close_o.valid) begin
        job_open_q <= ingest_store_bind_o.valid && !ingest_decision_close_o.valid;
      end
      for (int window = 0; window < WINDOWS; window++) begin
        if (claim_valid && (claim_window == WIN_W'(window))) begin
          owned_q[window] <= 1'b1;
        end else if (core_ingest_release_i.valid
                     && (core_ingest_release_i.window == WIN_W'(window))) begin
          owned_q[window] <= 1'b0;
        end
        if (desc_push && (close_desc.window == WIN_W'(window))) begin
          queued_q[window] <= 1'b1;
          handed_q[window] <= !close_desc.frame_error;
        end else if (core_ingest_release_i.valid
                     && (core_ingest_release_i.window == WIN_W'(window))) begin
          queued_q[window] <= 1'b0;
          handed_q[window] <= 1'b0;
        end
      end
      if (desc_push) begin
        last_push_window_q <= close_desc.window;
        push_seen_q <= 1'b1;
      end
      if (ingest_store_bind_o.valid) begin
        last_tag_q <= beat_tag;
        tag_seen_q <= 1'b1;
      end
      if (take_beat) begin
        last_round_q <= beat_round;
      end
    end
  end

  // windows of an attempt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_middle_q <= 1'b0;
      middle_seen_q <= 1'b0;
      last_middle_window_q <= 1'b0;
      last_middle_bank_q <= 1'b0;
      middle_released_q <= 1'b0;
      overrun_window_q <= 1'b0;
    end else begin
      if (middle_push || ingest_decision_close_o.valid) begin
        attempt_middle_q <= middle_push;
      end
      if (middle_push) begin
        middle_seen_q <= 1'b1;
        last_middle_window_q <= close_desc.window;
        last_middle_bank_q <= close_desc.bank;
        middle_released_q <= 1'b0;
      end else if (core_ingest_release_i.valid
                   && (core_ingest_release_i.window == last_middle_window_q)) begin
        middle_released_q <= 1'b1;
      end
      if (claim_valid || ingest_event_o.overrun) begin
        overrun_window_q <= ingest_event_o.overrun;
      end
    end
  end

  // beats taken from the slice
  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_configured_i |-> !slice_ingest_valid)
  else $error("beat at the slice head before the first good commit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_ingest_flush_i |-> !ingest_slice_ready)
  else $error("beat taken from the slice in a flush cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ingest_slice_ready |-> slice_ingest_valid)
  else $error("ready to the slice without a beat at its head");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_ingest_flush_i |=> !ingest_event_o.busy)
  else $error("job still open after a flush");

  // job start
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_store_bind_o.valid |-> beat_taken && (beat_round == '0) && regfile_ingest_enable_i)
  else $error("job started without a round-0 beat taken while enabled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_store_bind_o.valid |-> (ingest_store_bind_o.bank == store_active_bank_i))
  else $error("job bound to an inactive bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ingest_store_bind_o.valid |-> !job_open_q)
  else $error("job started while another is open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_event_o.tag_gap |-> ingest_store_bind_o.valid && tag_seen_q
                               && (beat_tag != last_tag_q + TAG_W'(1)))
  else $error("tag gap without a gap");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_store_bind_o.valid && tag_seen_q && (beat_tag != last_tag_q + TAG_W'(1))
    |-> ingest_event_o.tag_gap)
  else $error("tag gap missed");

  // job close
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_o.valid |-> job_open_q || ingest_store_bind_o.valid)
  else $error("close without an open job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_o.valid == (desc_push && !close_desc.middle))
  else $error("decision close differs from the attempt close");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_o.valid
    |-> (ingest_decision_close_o.window == close_desc.window)
        && (ingest_decision_close_o.bank == close_desc.bank))
  else $error("decision close names another window or bank than the descriptor");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_push && push_seen_q |-> (close_desc.window != last_push_window_q))
  else $error("windows not filled alternately");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_event_o.frame_error |-> ingest_decision_close_o.valid)
  else $error("frame error pulse without a close");

  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_push |-> desc_push_ready)
  else $error("descriptor queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_taken |-> gate_open)
  else $error("last beat taken through a closed admission gate");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ingest_event_o.busy == job_open_q)
  else $error("busy differs from the open job");

  // buffer ownership
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_valid |-> !owned_q[claim_window])
  else $error("buffer claimed while it is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_release_i.valid |-> owned_q[core_ingest_release_i.window])
  else $error("release of a free buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_push |-> owned_q[close_desc.window] || ingest_store_bind_o.valid)
  else $error("descriptor for a buffer not claimed");

  // middle windows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    middle_push
    |-> job_open_q && !close_desc.frame_error && (close_desc.outcome == '0)
        && (close_desc.tag == last_tag_q) && store_cfg_i[close_desc.bank].sliding.enable)
  else $error("middle descriptor outside a sliding attempt or with error fields");

  assert property (@(posedge clk_i) disable iff (!rst_ni) middle_push |-> !owned_q[!close_desc.window])
  else $error("middle window handed over while the other buffer is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_push && !close_desc.frame_error && attempt_middle_q |-> middle_released_q)
  else $error("later window handed over before the window before it was released");

  // carry writes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_i.valid && take_beat && !beat_flag && (core_ingest_carry_i.window == take_window)
    |-> (core_ingest_carry_i.row != beat_row))
  else $error("carry and a beat write the same block-row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_i.valid |-> !(claim_valid && (claim_window == core_ingest_carry_i.window)))
  else $error("carry into a buffer in the cycle it is claimed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_i.valid
    |-> owned_q[core_ingest_carry_i.window] && middle_seen_q
        && (core_ingest_carry_i.window != last_middle_window_q))
  else $error("carry into a free buffer or into the window being decoded");

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_carry_lane
    assign carry_lane_valid[lane] = (Z_W'(lane) < store_cfg_i[last_middle_bank_q].geometry.z);
  end

  assign carry_commit_rows = store_cfg_i[last_middle_bank_q].sliding.commit_rounds
                             * store_cfg_i[last_middle_bank_q].geometry.beats_per_round;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_i.valid
    |-> ((core_ingest_carry_i.data & ~carry_lane_valid) == '0)
        && ((MB_W * 2)'(core_ingest_carry_i.row) + carry_commit_rows
            < (MB_W * 2)'(store_cfg_i[last_middle_bank_q].geometry.mb)))
  else $error("carry row past the retained rows or lane past Z");

  // overrun
  assert property (@(posedge clk_i) disable iff (!rst_ni) ingest_event_o.overrun |-> !overrun_window_q)
  else $error("second overrun pulse in one window");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_event_o.overrun |-> attempt_middle_q && slice_ingest_valid && !ingest_slice_ready)
  else $error("overrun without a waiting beat of a later window");

  // handed-over windows
  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    assert property (@(posedge clk_i) disable iff (!rst_ni) handed_q[window] |=> $stable(
        ingest_core_syndrome_o[window]
    ))
    else $error("window written while the core owns it");

    assert property (@(posedge clk_i) disable iff (!rst_ni) handed_q[window] |=> $stable(
        ingest_core_flags_o[window]
    ))
    else $error("flag words written while the core owns them");
  end

  // descriptor hand-off
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o && !core_ingest_desc_ready_i
    |=> ingest_core_desc_valid_o && $stable(
      ingest_core_desc_o
  ))
  else $error("descriptor changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o |-> queued_q[ingest_core_desc_o.window])
  else $error("descriptor for a window not handed over");

  // The carry of the window before may still write the buffer of a frame-error
  // descriptor, so its contents are checked for decoded windows only.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o && !ingest_core_desc_o.frame_error
    |-> ingest_core_desc_o.zero_syndrome == (ingest_core_syndrome_o[ingest_core_desc_o.window] == '0))
  else $error("zero-syndrome flag disagrees with the window");

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
    assign desc_lane_valid[lane] = (Z_W'(lane) < store_cfg_i[ingest_core_desc_o.bank].geometry.z);
  end

  for (genvar row = 0; row < MB_MAX; row++) begin : g_row
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingest_core_desc_valid_o
      && (MB_W'(row) >= store_cfg_i[ingest_core_desc_o.bank].geometry.mb)
      |-> (ingest_core_syndrome_o[ingest_core_desc_o.window][row] == '0))
    else $error("window row past MB not zero");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ingest_core_desc_valid_o
      |-> ((ingest_core_syndrome_o[ingest_core_desc_o.window][row] & ~desc_lane_valid) == '0))
    else $error("window lane past Z not zero");
  end

  // registered geometry copy of the bank a beat uses
  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_beat_lane
    assign beat_lanes_expected[lane] = (Z_W'(lane) < store_cfg_i[beat_bank].geometry.z);
  end

  assign beat_commit_rows = store_cfg_i[beat_bank].sliding.commit_rounds
                            * store_cfg_i[beat_bank].geometry.beats_per_round;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid
    |-> (beat_lanes == beat_lanes_expected)
        && (beat_mb_last == store_cfg_i[beat_bank].geometry.mb - MB_W'(1))
        && (beat_bpr_last == store_cfg_i[beat_bank].geometry.beats_per_round - MB_W'(1))
        && (beat_sliding == store_cfg_i[beat_bank].sliding.enable))
  else $error("registered geometry of the beat bank is stale");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid && beat_sliding
    |-> ((MB_W * 2)'(beat_restart) + beat_commit_rows
         == (MB_W * 2)'(store_cfg_i[beat_bank].geometry.mb)))
  else $error("registered restart row of the beat bank is stale");

  assign beat_words = (MB_W + FB_W)'(store_cfg_i[beat_bank].geometry.rounds)
                      * (MB_W + FB_W)'(store_cfg_i[beat_bank].erasure.flag_beats);
  assign beat_commit_words = (MB_W + FB_W)'(store_cfg_i[beat_bank].sliding.commit_rounds)
                             * (MB_W + FB_W)'(store_cfg_i[beat_bank].erasure.flag_beats);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid && beat_flagged
    |-> (FB_W'(beat_flag_last) + FB_W'(1) == store_cfg_i[beat_bank].erasure.flag_beats)
        && ((MB_W + FB_W)'(beat_word_last) + (MB_W + FB_W)'(1) == beat_words))
  else $error("registered flag framing of the beat bank is stale");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid
    |-> beat_flagged == (store_cfg_i[beat_bank].erasure.flag_beats != '0))
  else $error("registered flag enable of the beat bank is stale");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid && beat_flagged && beat_sliding
    |-> ((MB_W + FB_W)'(beat_word_commit) == beat_commit_words)
        && ((MB_W + FB_W)'(beat_word_restart) + beat_commit_words == beat_words))
  else $error("registered flag copy range of the beat bank is stale");

  // flag beats
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_flag |-> job_open_q && beat_flagged)
  else $error("flag beat outside a flagged job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_beat && beat_flag |-> (beat_word <= beat_word_last))
  else $error("flag word past the window's words");

  // flag copy of a sliding window
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_active |-> job_open_q)
  else $error("flag copy outside an open attempt");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_push && !close_desc.frame_error |-> !(copy_active && (copy_window_q == close_desc.window)))
  else $error("window handed over before its flag copy ended");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_active && take_beat && beat_flag && (take_window == copy_window_q)
    |-> (beat_word != copy_write_q))
  else $error("flag copy and a flag beat write the same word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_active && take_beat && beat_flag |-> (take_window == copy_window_q))
  else $error("flag beat into the source buffer of a copy");

  // admission rule of a job's last beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid
    |-> gate_open == ((core_ingest_remaining_i == '0)
                      || ((CYCLES_W + 1)'(core_ingest_remaining_i)
                          + (CYCLES_W + 1)'(store_job_cycles_i[beat_bank])
                          <= (CYCLES_W + 1)'(store_cfg_i[beat_bank].deadline))))
  else $error("admission gate disagrees with the deadline rule");

  logic unused_fields;
  assign unused_fields = ^{slice_ingest_user, close_desc.zero_syndrome};

  // framing cases seen
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_o.valid && !ingest_event_o.frame_error);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_o.valid && ingest_event_o.frame_error && !beat_taken && slice_ingest_valid);

  cover property (@(posedge clk_i) disable iff (!rst_ni) regfile_ingest_flush_i && job_open_q);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_ingest_flush_i && job_open_q && slice_ingest_valid);

  cover property (@(posedge clk_i) disable iff (!rst_ni) ingest_event_o.tag_gap);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid && slice_ingest_last && !ingest_slice_ready && job_open_q && !gate_open);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_store_bind_o.valid && ingest_decision_close_o.valid);

  // flag cases seen
  assign close_words = (MB_W + FB_W)'(store_cfg_i[close_desc.bank].geometry.rounds)
                       * (MB_W + FB_W)'(store_cfg_i[close_desc.bank].erasure.flag_beats);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_decision_close_o.valid && !ingest_event_o.frame_error
    && (store_cfg_i[close_desc.bank].erasure.flag_beats != '0)
    && (close_words == (MB_W + FB_W)'(FW_MAX)));

  cover property (@(posedge clk_i) disable iff (!rst_ni) copy_active && (copy_data != '0));

  // sliding-window cases seen
  cover property (@(posedge clk_i) disable iff (!rst_ni) middle_push);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    desc_push && !close_desc.frame_error && !close_desc.middle && attempt_middle_q);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_i.valid && take_beat && (core_ingest_carry_i.window == take_window));

  cover property (@(posedge clk_i) disable iff (!rst_ni) ingest_event_o.overrun);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_ingest_flush_i && job_open_q && attempt_middle_q);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    take_beat && job_open_q && (beat_round == ROUND_W'(1)) && (last_round_q == ROUND_LAST));

endmodule
