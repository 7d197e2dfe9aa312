module imb_formal_decision_mirror_sva
  import imb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input core_token_t                   core_decision_token_i,
    input logic                          core_decision_token_valid_i,
    input logic                          decision_core_token_ready_o,
    input bank_event_t                   decision_store_release_o,
    input logic                          m_axis_tvalid_o,
    input logic                          m_axis_tready_i,
    input logic        [AXIS_DATA_W-1:0] m_axis_tdata_o,
    input logic                          m_axis_tlast_o
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned PENDING_W = QUEUE_W + 1;
  localparam int unsigned STALL_MAX = 2;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0]       status;
  } job_entry_t;

  decision_beat_t                 beat;
  logic                           token_take;
  logic                           beat_out;
  job_entry_t                     queue_q    [QUEUE_DEPTH];
  logic           [  QUEUE_W-1:0] head_q;
  logic           [  QUEUE_W-1:0] tail_q;
  logic           [PENDING_W-1:0] pending_q;
  logic           [          2:0] stall_q;

  assign beat = decision_beat_t'(m_axis_tdata_o);
  assign token_take = core_decision_token_valid_i && decision_core_token_ready_o;
  assign beat_out = m_axis_tvalid_o && m_axis_tready_i;

  // tokens taken and not yet sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      pending_q <= '0;
    end else begin
      if (token_take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (beat_out && (pending_q != '0)) begin
        head_q <= head_q + 1'b1;
      end
      pending_q <= pending_q + PENDING_W'(token_take) - PENDING_W'(beat_out && (pending_q != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_take) begin
      queue_q[tail_q] <= '{tag: core_decision_token_i.tag, status: core_decision_token_i.status};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if ((pending_q != '0) && !m_axis_tvalid_o) begin
      stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
    end else begin
      stall_q <= '0;
    end
  end

  // every token yields one beat, in order, with its tag
  a_no_beat_without_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_out |-> (pending_q != '0));

  a_pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q <= PENDING_W'(OUT_FIFO_DEPTH));

  a_beat_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_out && (pending_q != '0)
    |-> (beat.tag == queue_q[head_q].tag) && (beat.status == queue_q[head_q].status));

  a_beat_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall_q <= 3'(STALL_MAX));

  a_release_with_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_store_release_o.valid == token_take);

  a_release_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> (decision_store_release_o.bank == core_decision_token_i.bank));

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ));

  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_o |-> m_axis_tlast_o);

endmodule

module imb_formal_core_mirror_sva
  import imb_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input bank_cfg_array_t                              store_cfg_i,
    input job_desc_t                                    ingest_core_desc_i,
    input logic                                         ingest_core_desc_valid_i,
    input logic                                         core_ingest_desc_ready_o,
    input window_syndrome_t [WINDOWS-1:0]               ingest_core_syndrome_i,
    input window_event_t                                core_ingest_release_o,
    input carry_write_t                                 core_ingest_carry_o,
    input logic             [  BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,
    input core_token_t                                  core_decision_token_o,
    input logic                                         core_decision_token_valid_o,
    input logic                                         decision_core_token_ready_i,
    input post_word_t       [ NB_MAX-1:0]               post_q,
    input logic                                         core_idle,
    input logic                                         sched_idle,
    input logic                                         sched_history_valid,
    input logic                                         sched_core_valid_s1,
    input logic                                         valid_s2_q,
    input logic                                         valid_s3_q,
    input logic                                         valid_s4_q,
    input logic                                         cn_valid_s3,
    input logic                                         cn_valid_s4,
    input logic                                         verdict_valid,
    input logic                                         carry_busy,
    input logic                                         init_wr_valid_q,
    input logic                                         core_hold,
    input logic             [ NB_MAX-1:0]               post_we,
    input logic             [   NB_W-1:0]               job_nb,
    input conf_start_t                                  core_conf_start_o,
    input conf_result_t                                 conf_core_result_i,
    input table_req_t                                   core_store_llr_req_o,
    input logic             [LLR_ROW_W-1:0]             store_core_llr_rdata_i,
    input flag_words_t      [  WINDOWS-1:0]             ingest_core_flags_i,
    input post_init_t                                   init_post_write,
    input bank_perm_array_t                             store_perm_i,
    input post_word_t                                   post_dem_q,
    input logic                                         post_dem_we
);

  typedef logic [BENES_N-1:0][BENES_LOG-1:0] lane_index_t;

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

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned HELD_W = QUEUE_W + 1;
  localparam int unsigned AGE_W = CYCLES_W + 1;
  localparam int unsigned CARRY_COUNT_W = MB_W;
  // the slice and the descriptor queue lie between the port and the core
  localparam int unsigned HANDOFF_CYCLES = 2;

  logic                          desc_take;
  logic                          token_take;
  logic                          window_release;
  logic                          token_first;
  logic                          token_shown_q;
  job_desc_t                     queue_q        [QUEUE_DEPTH];
  logic      [      QUEUE_W-1:0] head_q;
  logic      [      QUEUE_W-1:0] tail_q;
  logic      [       HELD_W-1:0] held_q;
  logic      [        AGE_W-1:0] age_q;
  job_desc_t                     oldest;
  logic                          oldest_live;
  logic      [     CYCLES_W-1:0] oldest_bound;
  logic      [      WINDOWS-1:0] window_middle_q;
  logic                          decode_window_q;
  logic                          decode_middle_q;
  logic                          decode_bank_q;
  logic      [CARRY_COUNT_W-1:0] carry_count_q;
  logic                          conf_open_q;
  bank_cfg_t                     decode_cfg;
  logic      [CARRY_COUNT_W-1:0] decode_carry_rows;
  lane_mask_t                    decode_lanes;
  lane_mask_t                    decode_dem_lanes;
  logic      [       NB_MAX-1:0] decode_columns;
  logic      [       NB_MAX-1:0] col_mask_expected;

  assign desc_take = ingest_core_desc_valid_i && core_ingest_desc_ready_o;
  assign token_take = core_decision_token_valid_o && decision_core_token_ready_i;
  assign window_release = core_ingest_release_o.valid;
  assign token_first = core_decision_token_valid_o && !token_shown_q;

  // descriptors taken and not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
      token_shown_q <= 1'b0;
    end else begin
      if (desc_take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (window_release && (held_q != '0)) begin
        head_q <= head_q + 1'b1;
      end
      held_q <= held_q + HELD_W'(desc_take) - HELD_W'(window_release && (held_q != '0));
      token_shown_q <= core_decision_token_valid_o && !decision_core_token_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_take) begin
      queue_q[tail_q] <= ingest_core_desc_i;
    end
  end

  // middle windows held, and the descriptor in the decoder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_middle_q <= '0;
    end else begin
      for (int window = 0; window < WINDOWS; window++) begin
        if (desc_take && (ingest_core_desc_i.window == WIN_W'(window))) begin
          window_middle_q[window] <= ingest_core_desc_i.middle;
        end else if (window_release && (core_ingest_release_o.window == WIN_W'(window))) begin
          window_middle_q[window] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_window_q <= 1'b0;
      decode_middle_q <= 1'b0;
      decode_bank_q <= 1'b0;
      carry_count_q <= '0;
    end else if (desc_take) begin
      decode_window_q <= ingest_core_desc_i.window;
      decode_middle_q <= ingest_core_desc_i.middle;
      decode_bank_q <= ingest_core_desc_i.bank;
      carry_count_q <= '0;
    end else if (core_ingest_carry_o.valid) begin
      carry_count_q <= carry_count_q + 1'b1;
    end
  end

  // confidence pass of the window in the decoder, started and not yet returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conf_open_q <= 1'b0;
    end else if (desc_take) begin
      conf_open_q <= 1'b0;
    end else if (core_conf_start_o.valid) begin
      conf_open_q <= 1'b1;
    end else if (conf_core_result_i.valid) begin
      conf_open_q <= 1'b0;
    end
  end

  assign decode_cfg = store_cfg_i[decode_bank_q];
  assign decode_carry_rows = CARRY_COUNT_W'(int'(decode_cfg.geometry.mb)
      - int'(decode_cfg.sliding.commit_rounds) * int'(decode_cfg.geometry.beats_per_round));
  assign col_mask_expected = decode_middle_q ? decode_cfg.sliding.commit_mask : '1;

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      decode_lanes[lane] = (Z_W'(lane) < decode_cfg.geometry.z);
      decode_dem_lanes[lane] = (NX_W'(lane) < decode_cfg.dem.nx);
    end
    for (int col = 0; col < NB_MAX; col++) begin
      decode_columns[col] = (NB_W'(col) < decode_cfg.geometry.nb);
    end
  end

  // age of the oldest window, from its hand-off or the previous release, while no token waits
  assign oldest_live = (held_q != '0) || ingest_core_desc_valid_i;
  assign oldest = (held_q != '0) ? queue_q[head_q] : ingest_core_desc_i;
  assign oldest_bound = oldest.middle
                      ? store_job_cycles_i[oldest.bank]
                        + CYCLES_W'(store_cfg_i[oldest.bank].geometry.mb)
                        + CYCLES_W'(PIPE_DEPTH - HANDOFF_CYCLES)
                      : store_job_cycles_i[oldest.bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (window_release || !oldest_live) begin
      age_q <= '0;
    end else if (!core_decision_token_valid_o && (age_q != '1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // hard decision syndrome over the bank of the token
  bank_cfg_t        token_cfg;
  window_syndrome_t token_syndrome;
  logic             syndrome_match;

  assign token_cfg = store_cfg_i[core_decision_token_o.bank];
  assign token_syndrome = ingest_core_syndrome_i[core_decision_token_o.window];

  always_comb begin
    syndrome_match = 1'b1;
    for (int row = 0; row < MB_MAX; row++) begin
      lane_index_t [PERM_SLOTS-1:0] sources;
      for (int k = 0; k < PERM_SLOTS; k++) begin
        sources[k] = dem_sources(store_perm_i[core_decision_token_o.bank][row][k].setting);
      end
      for (int lane = 0; lane < Z_MAX; lane++) begin
        logic parity;
        parity = token_syndrome[row][lane];
        for (int slot = 0; slot < SLOTS; slot++) begin
          int unsigned column_lane;
          logic        circulant;
          column_lane = lane + int'(token_cfg.rows[row][slot].shift);
          if (column_lane >= int'(token_cfg.geometry.z)) begin
            column_lane = column_lane - int'(token_cfg.geometry.z);
          end
          circulant = token_cfg.rows[row][slot].valid;
          if ((slot >= PERM_FIRST_SLOT) && token_cfg.dem.perm_enable[row][slot-PERM_FIRST_SLOT]) begin
            circulant = 1'b0;
          end
          if (circulant && (column_lane < Z_MAX)) begin
            parity ^= post_q[token_cfg.rows[row][slot].col][column_lane][POST_W-1];
          end
        end
        for (int k = 0; k < PERM_SLOTS; k++) begin
          if ((token_cfg.dem.nx != '0) && token_cfg.dem.perm_enable[row][k]
              && store_perm_i[core_decision_token_o.bank][row][k].mask[lane]
              && (int'(sources[k][lane]) < Z_MAX)) begin
            parity ^= post_dem_q[sources[k][lane]][POST_W-1];
          end
        end
        if ((row < int'(token_cfg.geometry.mb)) && (lane < int'(token_cfg.geometry.z)) && parity) begin
          syndrome_match = 1'b0;
        end
      end
    end
  end

  // every descriptor is released once, in order, and all but a middle window yield a token
  a_no_release_without_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_release |-> (held_q != '0));

  a_release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_release && (held_q != '0)
    |-> (core_ingest_release_o.window == queue_q[head_q].window)
        && (token_take == !queue_q[head_q].middle));

  a_token_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take && (held_q != '0)
    |-> (core_decision_token_o.tag == queue_q[head_q].tag)
        && (core_decision_token_o.outcome == queue_q[head_q].outcome)
        && (core_decision_token_o.bank == queue_q[head_q].bank)
        && (core_decision_token_o.window == queue_q[head_q].window)
        && ((core_decision_token_o.status == STATUS_FRAME_ERROR)
            == queue_q[head_q].frame_error));

  a_release_with_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_take |-> window_release && (core_ingest_release_o.window == core_decision_token_o.window));

  a_token_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_decision_token_valid_o && !decision_core_token_ready_i
    |=> core_decision_token_valid_o && $stable(
      core_decision_token_o
    ));

  // a middle window is finished before the next descriptor is taken
  a_middle_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_take |-> (window_middle_q == '0));

  // carry of a middle window, in order, into the other buffer, before its release
  a_carry_other_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_o.valid
    |-> window_middle_q[decode_window_q] && (core_ingest_carry_o.window != decode_window_q));

  a_carry_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_o.valid
    |-> (MB_W'(core_ingest_carry_o.row) == carry_count_q) && (carry_count_q < decode_carry_rows));

  a_carry_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_ingest_carry_o.valid |-> ((core_ingest_carry_o.data & ~decode_lanes) == '0));

  a_carry_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_release && window_middle_q[core_ingest_release_o.window]
    |-> (carry_count_q + CARRY_COUNT_W'(core_ingest_carry_o.valid)) == decode_carry_rows);

  a_middle_conf_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_release && window_middle_q[core_ingest_release_o.window] |-> !conf_open_q);

  // confidence pass over the committed block-columns of a middle window
  a_conf_col_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_conf_start_o.valid
    |-> (((core_conf_start_o.col_mask ^ col_mask_expected) & decode_columns) == '0));

  // the DEM word of the pass: its lanes below NX, committed ones only in a middle window
  a_conf_dem_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_conf_start_o.valid
    |-> (core_conf_start_o.dem == (decode_cfg.dem.nx != '0))
        && (!core_conf_start_o.dem
            || (core_conf_start_o.dem_mask
                == (decode_dem_lanes & (decode_middle_q ? decode_cfg.dem.commit_mask : '1)))));

  // converged only when the hard decision reproduces the syndrome
  a_converged_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    token_first && (core_decision_token_o.status == STATUS_DECODED)
    && core_decision_token_o.converged |-> syndrome_match);

  // latency bound of the oldest window: job time, or window time less the hand-off
  a_latency_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    oldest_live && !core_decision_token_valid_o |-> (age_q <= AGE_W'(oldest_bound)));

  // an idle core holds nothing of its last job but data
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_idle
    |-> sched_idle && !sched_history_valid && !sched_core_valid_s1 && !valid_s2_q && !valid_s3_q
        && !valid_s4_q && !cn_valid_s3 && !cn_valid_s4 && !verdict_valid && !init_wr_valid_q
        && !core_conf_start_o.valid && !core_decision_token_valid_o && !carry_busy
        && !core_ingest_carry_o.valid);

  // posterior held from the verdict to the token
  logic [NB_MAX-1:0] code_columns;

  always_comb begin
    for (int col = 0; col < NB_MAX; col++) begin
      code_columns[col] = (NB_W'(col) < job_nb);
    end
  end

  a_post_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_hold |-> ((post_we & code_columns) == '0) && !post_dem_we);

  // a pass abandoned by a timeout never ends as the next pass starts
  a_conf_result_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(core_conf_start_o.valid && conf_core_result_i.valid));

  // initial posterior, checked against the table data that comes with the write
  erasure_source_t            prior_source;
  logic                       prior_dem;
  lane_mask_t                 prior_request_lanes;
  logic                       prior_check_q;
  logic       [    COL_W-1:0] prior_col_q;
  lane_mask_t                 prior_erased_q;
  lane_mask_t                 prior_lanes_q;
  post_t                      prior_value_q;
  post_word_t                 prior_word;

  assign prior_dem = (core_store_llr_req_o.col == COL_W'(DEM_COL));
  assign prior_source = prior_dem ? decode_cfg.dem.source : decode_cfg.erasure.source[core_store_llr_req_o.col];
  assign prior_request_lanes = prior_dem ? decode_dem_lanes : decode_lanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_check_q <= 1'b0;
      prior_col_q <= '0;
      prior_erased_q <= '0;
      prior_lanes_q <= '0;
      prior_value_q <= '0;
    end else begin
      prior_check_q <= core_store_llr_req_o.valid;
      if (core_store_llr_req_o.valid) begin
        prior_col_q <= core_store_llr_req_o.col;
        prior_erased_q <= '0;
        if ((decode_cfg.erasure.flag_beats != '0) && prior_source.enable
            && (int'(prior_source.word) < FW_MAX)) begin
          prior_erased_q <= ingest_core_flags_i[decode_window_q][prior_source.word] & prior_request_lanes;
        end
        prior_lanes_q <= prior_request_lanes;
        prior_value_q <= post_t'(decode_cfg.erasure.prior);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      if (prior_erased_q[lane]) begin
        prior_word[lane] = prior_value_q;
      end else if (prior_lanes_q[lane]) begin
        prior_word[lane] = post_t'(store_core_llr_rdata_i[lane*LLR_W+:LLR_W]);
      end else begin
        prior_word[lane] = '0;
      end
    end
  end

  a_prior_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prior_check_q |-> init_post_write.valid && (init_post_write.col == prior_col_q)
                      && (init_post_write.word == prior_word));

endmodule

module imb_formal_store_mirror_sva
  import imb_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input bank_cfg_array_t                    store_cfg_o,
    input bank_event_t                        ingest_store_bind_i,
    input bank_event_t                        decision_store_release_i,
    input logic                               llr_write,
    input logic            [TABLE_ADDR_W-1:0] llr_addr,
    input logic                               support_write,
    input logic            [TABLE_ADDR_W-1:0] support_addr,
    input bank_perm_array_t                   store_perm_o,
    input bank_view_array_t                   store_view_o
);

  localparam int unsigned JOBS_W = 3;
  localparam int unsigned BANK_ROW_BIT = TABLE_ADDR_W - 1;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                   bind_hit;
    logic                   release_hit;
    logic      [JOBS_W-1:0] jobs_q;
    logic                   in_use;
    logic                   held_next;
    logic                   held_last_q;
    bank_cfg_t              cfg_last_q;
    bank_perm_t             perm_last_q;
    bank_view_t             view_last_q;

    assign bind_hit = ingest_store_bind_i.valid && (ingest_store_bind_i.bank == BANK_W'(bank));
    assign release_hit = decision_store_release_i.valid
                         && (decision_store_release_i.bank == BANK_W'(bank));
    assign in_use = (jobs_q != '0) || bind_hit;
    assign held_next = (jobs_q != '0) && !(release_hit && (jobs_q == JOBS_W'(1))) || bind_hit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        jobs_q <= '0;
      end else begin
        jobs_q <= jobs_q + JOBS_W'(bind_hit) - JOBS_W'(release_hit && (jobs_q != '0));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_last_q <= 1'b0;
      end else begin
        held_last_q <= held_next;
      end
    end

    always_ff @(posedge clk_i) begin
      cfg_last_q  <= store_cfg_o[bank];
      perm_last_q <= store_perm_o[bank];
      view_last_q <= store_view_o[bank];
    end

    // a bank with a job bound keeps its fields and table rows
    a_release_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_hit |-> (jobs_q != '0));

    a_fields_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_last_q |-> (store_cfg_o[bank] == cfg_last_q));

    a_perm_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_last_q |-> (store_perm_o[bank] == perm_last_q) && (store_view_o[bank] == view_last_q));

    a_llr_rows_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_use && llr_write |-> (llr_addr[BANK_ROW_BIT] != BANK_W'(bank)));

    a_support_rows_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_use && support_write |-> (support_addr[BANK_ROW_BIT] != BANK_W'(bank)));
  end

endmodule

module imb_formal_osd_mirror_sva
  import imb_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input osd_start_t                               core_osd_start_i,
    input logic                                     core_osd_abort_i,
    input row_slots_t       [MB_MAX-1:0]            core_osd_rows_i,
    input window_syndrome_t                         core_osd_residual_i,
    input osd_result_t                              osd_core_result_o,
    input osd_event_t                               osd_core_event_o,
    input osd_group_t                               select_build_group,
    input logic             [ K_MAX-1:0]            sweep_build_winner,
    input bank_view_array_t                         store_osd_view_i
);

  localparam int unsigned AGE_W = CYCLES_W;
  localparam int unsigned GROUP_W = $clog2(OSD_GROUPS + 1);

  logic                                   pending_q;
  logic             [   AGE_W-1:0]        age_q;
  logic             [   AGE_W-1:0]        bound_q;
  logic             [    MB_W-1:0]        pass_mb_q;
  logic             [     Z_W-1:0]        pass_z_q;
  logic                                   pass_bank_q;
  logic             [ GROUP_W-1:0]        group_count_q;
  logic             [   K_MAX-1:0]        cand_valid_q;
  logic             [   K_MAX-1:0][COL_W-1:0] cand_col_q;
  logic             [   K_MAX-1:0][LANE_W-1:0] cand_lane_q;
  window_syndrome_t                       winner_syndrome;
  logic                                   syndrome_match;

  // O(b) of the pass, counted from its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      age_q <= '0;
      bound_q <= '0;
      pass_mb_q <= '0;
      pass_z_q <= '0;
      pass_bank_q <= 1'b0;
    end else if (core_osd_start_i.valid) begin
      pending_q <= 1'b1;
      age_q <= AGE_W'(1);
      bound_q <= AGE_W'(OSD_FIXED_CYCLES + int'(core_osd_start_i.nb) + int'(core_osd_start_i.dem)
                        + int'(core_osd_start_i.k)
                        + 2 * ((int'(core_osd_start_i.k) + OSD_GROUP - 1) / OSD_GROUP));
      pass_mb_q <= core_osd_start_i.mb;
      pass_z_q <= core_osd_start_i.z;
      pass_bank_q <= core_osd_start_i.bank;
    end else if (core_osd_abort_i || osd_core_result_o.valid) begin
      pending_q <= 1'b0;
      age_q <= '0;
    end else if (pending_q && (age_q != '1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // candidates of every list position, as the selection issues them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_count_q <= '0;
      cand_valid_q <= '0;
      cand_col_q <= '0;
      cand_lane_q <= '0;
    end else if (core_osd_start_i.valid) begin
      group_count_q <= '0;
      cand_valid_q <= '0;
    end else if (select_build_group.valid) begin
      group_count_q <= group_count_q + 1'b1;
      for (int member = 0; member < OSD_GROUP; member++) begin
        for (int position = 0; position < K_MAX; position++) begin
          if (position == int'(group_count_q) * OSD_GROUP + member) begin
            cand_valid_q[position] <= select_build_group.cand_valid[member];
            cand_col_q[position] <= select_build_group.cand[member].col;
            cand_lane_q[position] <= select_build_group.cand[member].lane;
          end
        end
      end
    end
  end

  // H_S x* over the checks of the pass
  always_comb begin
    winner_syndrome = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        for (int position = 0; position < K_MAX; position++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            logic [Z_W:0] check_lane;
            check_lane = (Z_W + 1)'(cand_lane_q[position]) + (Z_W + 1)'(pass_z_q)
                         - (Z_W + 1)'(core_osd_rows_i[row][slot].shift);
            if (check_lane >= (Z_W + 1)'(pass_z_q)) begin
              check_lane = check_lane - (Z_W + 1)'(pass_z_q);
            end
            if (sweep_build_winner[position] && cand_valid_q[position] && (MB_W'(row) < pass_mb_q)
                && core_osd_rows_i[row][slot].valid
                && (core_osd_rows_i[row][slot].col == cand_col_q[position])
                && (check_lane == (Z_W + 1)'(lane))) begin
              winner_syndrome[row][lane] ^= 1'b1;
            end
          end
        end
      end
    end

    // DEM candidates through the column view of the bank
    for (int position = 0; position < K_MAX; position++) begin
      if (sweep_build_winner[position] && cand_valid_q[position] && (cand_col_q[position] == COL_W'(DEM_COL))) begin
        for (int edge_index = 0; edge_index < COL_WEIGHT_MAX; edge_index++) begin
          dem_edge_t dem_edge;
          dem_edge = store_osd_view_i[pass_bank_q][cand_lane_q[position]][edge_index];
          if (dem_edge.valid && (MB_W'(dem_edge.row) < pass_mb_q)) begin
            winner_syndrome[dem_edge.row][dem_edge.lane] ^= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    syndrome_match = 1'b1;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if ((MB_W'(row) < pass_mb_q) && (Z_W'(lane) < pass_z_q)
            && (winner_syndrome[row][lane] != core_osd_residual_i[row][lane])) begin
          syndrome_match = 1'b0;
        end
      end
    end
  end

  // a result exactly O(b) after a start that was not aborted, and no other
  a_osd_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid == (pending_q && (age_q == bound_q)));

  a_osd_run_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_event_o.run == osd_core_result_o.valid);

  // a solved pass reproduces the residual
  a_osd_solved_syndrome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    osd_core_result_o.valid && osd_core_result_o.solved && pending_q |-> syndrome_match);

endmodule

bind imb_decision imb_formal_decision_mirror_sva u_formal_decision_mirror_sva (.*);

// SCHED_IDLE is the first state of the scheduler
bind imb_core imb_formal_core_mirror_sva u_formal_core_mirror_sva (
    .*,
    .post_q(u_posterior.post_q),
    .post_dem_q(u_posterior.dem_q),
    .post_dem_we(u_posterior.dem_we),
    .core_idle(u_control.state_q == imb_pkg::CORE_IDLE),
    .sched_idle(u_scheduler.state_q == 2'd0),
    .sched_history_valid(|u_scheduler.history_valid_q),
    .cn_valid_s3(u_cn_array.cn_valid_s3_q),
    .cn_valid_s4(u_cn_array.cn_valid_s4_q),
    .verdict_valid(u_convergence.verdict_valid_q),
    .carry_busy(carry_s2_q || u_carry.pending_q),
    .core_hold((u_control.state_q == imb_pkg::CORE_FINISH)
               || ((u_control.state_q == imb_pkg::CORE_TOKEN) && (u_control.token_q.status == imb_pkg::STATUS_DECODED))),
    .init_wr_valid_q(u_init.init_wr_valid_q),
    .post_we(u_posterior.post_we),
    .job_nb(u_control.job_cfg_q.geometry.nb),
    .init_post_write(init_post_write)
);

bind imb_code_store imb_formal_store_mirror_sva u_formal_store_mirror_sva (
    .*,
    .llr_write    (u_llr_ram.req_i && u_llr_ram.we_i),
    .llr_addr     (u_llr_ram.addr_i),
    .support_write(u_support_ram.req_i && u_support_ram.we_i),
    .support_addr (u_support_ram.addr_i)
);

bind imb_osd imb_formal_osd_mirror_sva u_formal_osd_mirror_sva (.*);

module imb_formal_osd_join_mirror_sva
  import imb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input osd_start_t                    core_osd_start,
    input logic                          core_osd_abort,
    input row_slots_t       [MB_MAX-1:0] core_osd_rows,
    input window_syndrome_t              core_osd_residual,
    input lane_mask_t                    core_osd_lane_valid,
    input conf_start_t                   core_conf_start,
    input logic                          conf_osd_tap_valid,
    input osd_result_t                   osd_core_result,
    input logic                          core_idle,
    input logic                          core_osd,
    input logic             [NB_MAX-1:0] post_we,
    input logic             [  NB_W-1:0] job_nb,
    input bank_cfg_array_t               store_cfg,
    input bank_cfg_t                     job_cfg,
    input logic             [BANK_W-1:0] job_bank,
    input lane_mask_t                    core_osd_dem_active
);

  logic              pending_q;
  logic [NB_MAX-1:0] code_columns;

  // pass started and neither aborted nor answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (core_osd_start.valid) begin
      pending_q <= 1'b1;
    end else if (core_osd_abort || osd_core_result.valid) begin
      pending_q <= 1'b0;
    end
  end

  always_comb begin
    for (int col = 0; col < NB_MAX; col++) begin
      code_columns[col] = (NB_W'(col) < job_nb);
    end
  end

  // the job keeps the fields of its bank
  a_job_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !core_idle
    |-> (job_cfg.osd == store_cfg[job_bank].osd)
        && (job_cfg.geometry == store_cfg[job_bank].geometry));

  // what the unit proofs of imb_osd assume of the core
  a_osd_start_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_start.valid
    |-> (core_osd_start.k >= OSD_K_W'(1)) && (core_osd_start.k <= OSD_K_W'(K_MAX))
        && (core_osd_start.order <= OSD_ORDER_W'(OSD_ORDER_MAX))
        && (core_osd_start.mb >= MB_W'(1)) && (core_osd_start.mb <= MB_W'(MB_MAX))
        && (core_osd_start.nb >= NB_W'(1)) && (core_osd_start.nb <= NB_W'(NB_MAX))
        && (core_osd_start.z >= Z_W'(2)) && (core_osd_start.z <= Z_W'(Z_MAX)));

  a_osd_start_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd_start.valid |-> !pending_q && !core_osd_abort);

  a_osd_no_tap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q |-> !core_conf_start.valid && !conf_osd_tap_valid);

  a_osd_abort_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_osd_abort |-> pending_q);

  // the job seen by a pass does not change under it
  a_osd_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q && $past(
      pending_q
  ) |-> $stable(
      core_osd_rows
  ) && $stable(
      core_osd_residual
  ) && $stable(
      core_osd_lane_valid
  ) && $stable(
      core_osd_dem_active
  ));

  // no pass outlives its job, and the posteriors hold while one runs
  a_osd_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_idle |-> !pending_q && !core_osd_start.valid && !core_osd_abort);

  a_osd_pending_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> core_osd);

  a_osd_post_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_osd |-> ((post_we & code_columns) == '0));

endmodule

// core states by their encoding (idle 0, OSD 6), as at the bind of imb_core
bind imb_top imb_formal_osd_join_mirror_sva u_formal_osd_join_mirror_sva (
    .*,
    .core_idle(u_core.u_control.state_q == 3'd0),
    .core_osd (u_core.u_control.state_q == 3'd6),
    .post_we  (u_core.u_posterior.post_we),
    .job_nb   (u_core.u_control.job_cfg_q.geometry.nb),
    .job_cfg  (u_core.u_control.job_cfg_q),
    .job_bank (u_core.u_control.job_q.bank)
);

module imb_formal_ingest_mirror_sva
  import imb_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input bank_cfg_array_t                      store_cfg_i,
    input job_desc_t                            ingest_core_desc_o,
    input logic                                 ingest_core_desc_valid_o,
    input logic                                 core_ingest_desc_ready_i,
    input window_syndrome_t [      WINDOWS-1:0] ingest_core_syndrome_o,
    input window_event_t                        core_ingest_release_i
);

  logic                     desc_take;
  logic       [WINDOWS-1:0] core_held_q;
  logic                     next_window_q;
  logic                     attempt_open_q;
  bank_cfg_t                desc_cfg;
  logic                     desc_syndrome_zero;
  logic                     desc_lanes_clear;

  assign desc_take = ingest_core_desc_valid_o && core_ingest_desc_ready_i;
  assign desc_cfg = store_cfg_i[ingest_core_desc_o.bank];

  // windows taken by the decoder and not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_held_q <= '0;
      next_window_q <= 1'b0;
      attempt_open_q <= 1'b0;
    end else begin
      if (desc_take) begin
        next_window_q <= !next_window_q;
        attempt_open_q <= ingest_core_desc_o.middle;
      end
      for (int window = 0; window < WINDOWS; window++) begin
        if (desc_take && (ingest_core_desc_o.window == WIN_W'(window))) begin
          core_held_q[window] <= 1'b1;
        end else if (core_ingest_release_i.valid && (core_ingest_release_i.window == WIN_W'(window))) begin
          core_held_q[window] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    desc_syndrome_zero = 1'b1;
    desc_lanes_clear = 1'b1;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (ingest_core_syndrome_o[ingest_core_desc_o.window][row][lane]) begin
          if (lane >= int'(desc_cfg.geometry.z)) begin
            desc_lanes_clear = 1'b0;
          end else if (row < int'(desc_cfg.geometry.mb)) begin
            desc_syndrome_zero = 1'b0;
          end
        end
      end
    end
  end

  // descriptors alternate windows
  a_handoff_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o |-> (ingest_core_desc_o.window == next_window_q));

  a_handoff_middle_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o && ingest_core_desc_o.middle
    |-> !ingest_core_desc_o.frame_error && (ingest_core_desc_o.outcome == '0)
        && desc_cfg.sliding.enable);

  // a later window waits until the window before it is released
  a_handoff_middle_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o && ingest_core_desc_o.middle |-> (core_held_q == '0));

  a_handoff_after_middle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o && attempt_open_q && !ingest_core_desc_o.frame_error
    |-> (core_held_q == '0));

  // window contents at the hand-off
  a_handoff_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o |-> desc_lanes_clear);

  a_handoff_zero_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_core_desc_valid_o && !ingest_core_desc_o.frame_error
    |-> (ingest_core_desc_o.zero_syndrome == desc_syndrome_zero));

  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    a_handoff_window_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_held_q[window] |-> $stable(ingest_core_syndrome_o[window]));
  end

endmodule

bind imb_ingest imb_formal_ingest_mirror_sva u_formal_ingest_mirror_sva (.*);
