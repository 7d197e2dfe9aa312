module imb_ingest
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // syndrome stream
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [    TUSER_W-1:0] s_axis_tuser_i,
    input  logic                   s_axis_tlast_i,

    // control
    input logic regfile_ingest_enable_i,
    input logic regfile_ingest_flush_i,

    // code store
    input  bank_cfg_array_t                           store_cfg_i,
    input  logic                                      store_active_bank_i,
    input  logic                                      store_configured_i,
    input  logic            [BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,
    output bank_event_t                               ingest_store_bind_o,

    // core
    input  logic             [CYCLES_W-1:0] core_ingest_remaining_i,
    output job_desc_t                       ingest_core_desc_o,
    output logic                            ingest_core_desc_valid_o,
    input  logic                            core_ingest_desc_ready_i,
    output window_syndrome_t [ WINDOWS-1:0] ingest_core_syndrome_o,
    output flag_words_t      [ WINDOWS-1:0] ingest_core_flags_o,
    input  window_event_t                   core_ingest_release_i,
    input  carry_write_t                    core_ingest_carry_i,

    // decision unit and status
    output close_event_t  ingest_decision_close_o,
    output ingest_event_t ingest_event_o
);

  localparam int unsigned DESC_W = $bits(job_desc_t);
  localparam int unsigned GATE_W = CYCLES_W + 1;
  localparam int unsigned DESC_COUNT_W = $clog2(WINDOWS + 1);
  localparam int unsigned WORDS_W = MB_W + FB_W;

  typedef enum logic [1:0] {
    FRAME_IDLE = 2'd0,
    FRAME_OPEN = 2'd1,
    FRAME_DISCARD = 2'd2
  } frame_state_e;

  typedef struct packed {
    logic last;
    logic [TUSER_W-1:0] user;
    lane_mask_t lanes;
  } slice_beat_t;

  typedef struct packed {
    logic [OUTCOME_W-1:0] outcome;
    logic [ROUND_W-1:0] round;
    logic [TAG_W-1:0] tag;
  } beat_user_t;

  typedef struct packed {
    logic [ROW_W-1:0] beat;
    logic [ROW_W-1:0] position;
    logic [FLAG_W-1:0] word;
    logic [FLAG_W-1:0] flag;
    logic flag_phase;
    logic [ROUND_W-1:0] round;
    logic first_round;
  } frame_count_t;

  localparam logic [ROUND_W-1:0] ROUND_LAST = '1;

  localparam frame_count_t FRAME_COUNT_START = '{
      beat: '0,
      position: '0,
      word: '0,
      flag: '0,
      flag_phase: 1'b0,
      round: '0,
      first_round: 1'b1
  };

  slice_beat_t                                     port_slice_beat;
  slice_beat_t                                     slice_ingest_beat;
  logic                                            slice_ingest_valid;
  logic                                            ingest_slice_ready;
  logic             [     TUSER_W-1:0]             slice_ingest_user;
  logic                                            slice_ingest_last;

  frame_state_e                                    state_q;
  frame_state_e                                    state_d;
  logic                                            state_en;
  frame_count_t                                    count_q;
  frame_count_t                                    count_d;
  frame_count_t                                    count_beat;
  logic             [       TAG_W-1:0]             job_tag_q;
  logic                                            job_bank_q;
  logic                                            job_window_q;
  logic                                            job_zero_q;
  logic                                            job_zero_d;
  logic                                            tag_seen_q;
  logic                                            next_window_q;
  logic                                            take_window;
  logic                                            later_window_q;
  logic                                            overrun_seen_q;
  logic             [     WINDOWS-1:0]             window_busy_q;
  logic             [     WINDOWS-1:0]             window_busy_d;
  logic             [     WINDOWS-1:0]             carry_zero_q;
  logic                                            carry_data_zero;
  logic                                            take_carry_zero;
  window_syndrome_t [     WINDOWS-1:0]             window_q;
  lane_mask_t                                      raw_q               [MB_MAX];
  lane_mask_t       [    2**ROW_W-1:0]             raw_padded;

  beat_user_t                                      beat_user;
  logic                                            beat_bank;
  lane_mask_t       [       BANKS-1:0]             bank_lanes_q;
  logic             [       BANKS-1:0][  MB_W-1:0] bank_mb_last_q;
  logic             [       BANKS-1:0][  MB_W-1:0] bank_bpr_last_q;
  logic             [       BANKS-1:0]             bank_sliding_q;
  logic             [       BANKS-1:0][ ROW_W-1:0] bank_restart_q;
  lane_mask_t                                      beat_lanes;
  logic             [        MB_W-1:0]             beat_mb_last;
  logic             [        MB_W-1:0]             beat_bpr_last;
  logic                                            beat_sliding;
  logic             [       ROW_W-1:0]             beat_restart;
  logic             [       ROW_W-1:0]             beat_row;
  lane_mask_t                                      beat_raw;
  lane_mask_t                                      beat_detector;
  logic                                            beat_detector_zero;
  logic                                            beat_final;
  logic                                            beat_closes;
  logic                                            beat_good;
  logic                                            beat_flag;
  logic                                            beat_zero;
  logic             [      FLAG_W-1:0]             beat_word;
  logic             [       BANKS-1:0]             bank_flagged_q;
  logic             [       BANKS-1:0][FLAG_W-1:0] bank_flag_last_q;
  logic             [       BANKS-1:0][FLAG_W-1:0] bank_word_last_q;
  logic             [       BANKS-1:0][FLAG_W-1:0] bank_word_restart_q;
  logic             [       BANKS-1:0][FLAG_W-1:0] bank_word_commit_q;
  logic                                            beat_flagged;
  logic             [      FLAG_W-1:0]             beat_flag_last;
  logic             [      FLAG_W-1:0]             beat_word_last;
  logic             [      FLAG_W-1:0]             beat_word_restart;
  logic             [      FLAG_W-1:0]             beat_word_commit;
  logic                                            flag_last;
  logic                                            round_last;
  logic                                            beat_middle;
  logic                                            beat_needs_window;
  logic                                            window_wait;
  logic                                            position_last;
  logic             [       BANKS-1:0][GATE_W-1:0] bank_room_q;
  logic             [      GATE_W-1:0]             beat_room;
  logic                                            gate_open;

  logic                                            frame_open;
  logic                                            beat_present;
  logic                                            flush;
  logic                                            start_candidate;
  logic                                            start_allowed;
  logic                                            start_fire;
  logic                                            rule_a;
  logic                                            rule_b;
  logic                                            take_open;
  logic                                            take_beat;
  logic                                            copy_wait;
  logic                                            drop_beat;
  logic                                            beat_accept;
  logic                                            middle_fire;
  logic                                            claim;
  logic                                            overrun_fire;

  logic                                            close_valid;
  logic                                            close_error;
  logic                                            desc_push;
  logic                                            close_taken;
  job_desc_t                                       close_desc;
  logic                                            desc_push_ready;
  logic             [DESC_COUNT_W-1:0]             desc_count;
  logic                                            desc_full;

  flag_words_t      [     WINDOWS-1:0]             flags_q;
  lane_mask_t       [   2**FLAG_W-1:0]             copy_source_padded;
  lane_mask_t                                      copy_data;
  logic             [      FLAG_W-1:0]             copy_remaining_q;
  logic             [      FLAG_W-1:0]             copy_read_q;
  logic             [      FLAG_W-1:0]             copy_write_q;
  logic                                            copy_window_q;
  logic                                            copy_active;
  logic                                            copy_en;

  // input slice
  assign port_slice_beat.last  = s_axis_tlast_i;
  assign port_slice_beat.user  = s_axis_tuser_i;
  assign port_slice_beat.lanes = s_axis_tdata_i[Z_MAX-1:0];

  imb_ingest_slice #(
      .WIDTH($bits(slice_beat_t))
  ) u_slice (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .store_configured_i  (store_configured_i),
      .port_slice_valid_i  (s_axis_tvalid_i),
      .port_slice_ready_o  (s_axis_tready_o),
      .port_slice_data_i   (port_slice_beat),
      .slice_ingest_valid_o(slice_ingest_valid),
      .ingest_slice_ready_i(ingest_slice_ready),
      .slice_ingest_data_o (slice_ingest_beat)
  );

  assign slice_ingest_user = slice_ingest_beat.user;
  assign slice_ingest_last = slice_ingest_beat.last;

  // beat fields
  assign beat_user = beat_user_t'(slice_ingest_user);
  assign frame_open = (state_q == FRAME_OPEN);
  assign beat_bank = frame_open ? job_bank_q : store_active_bank_i;
  assign count_beat = frame_open ? count_q : FRAME_COUNT_START;

  // geometry, sliding mode and admission room of each bank
  // These are registered per bank, so the beat path sees only a select by the
  // bank. A bank changes only while it is the shadow bank with no job in flight,
  // and it becomes active many cycles after its last write, so the copy of a bank
  // in use always matches its fields and job time.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_geometry
    lane_mask_t               bank_lanes;
    logic       [   MB_W-1:0] bank_commit_rows;
    logic       [WORDS_W-1:0] bank_words;
    logic       [WORDS_W-1:0] bank_commit_words;

    for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
      assign bank_lanes[lane] = (Z_W'(lane) < store_cfg_i[bank].geometry.z);
    end

    assign bank_commit_rows = MB_W'(store_cfg_i[bank].sliding.commit_rounds
                                    * store_cfg_i[bank].geometry.beats_per_round);

    assign bank_words = WORDS_W'(store_cfg_i[bank].geometry.rounds)
                        * WORDS_W'(store_cfg_i[bank].erasure.flag_beats);
    assign bank_commit_words = WORDS_W'(store_cfg_i[bank].sliding.commit_rounds)
                               * WORDS_W'(store_cfg_i[bank].erasure.flag_beats);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_lanes_q[bank] <= '0;
        bank_mb_last_q[bank] <= '0;
        bank_bpr_last_q[bank] <= '0;
        bank_sliding_q[bank] <= 1'b0;
        bank_restart_q[bank] <= '0;
        bank_room_q[bank] <= '0;
        bank_flagged_q[bank] <= 1'b0;
        bank_flag_last_q[bank] <= '0;
        bank_word_last_q[bank] <= '0;
        bank_word_restart_q[bank] <= '0;
        bank_word_commit_q[bank] <= '0;
      end else begin
        bank_lanes_q[bank] <= bank_lanes;
        bank_mb_last_q[bank] <= store_cfg_i[bank].geometry.mb - MB_W'(1);
        bank_bpr_last_q[bank] <= store_cfg_i[bank].geometry.beats_per_round - MB_W'(1);
        bank_sliding_q[bank] <= store_cfg_i[bank].sliding.enable;
        bank_restart_q[bank] <= ROW_W'(store_cfg_i[bank].geometry.mb - bank_commit_rows);
        bank_room_q[bank] <=
            GATE_W'(store_cfg_i[bank].deadline) - GATE_W'(store_job_cycles_i[bank]);
        bank_flagged_q[bank] <= (store_cfg_i[bank].erasure.flag_beats != '0);
        bank_flag_last_q[bank] <= FLAG_W'(store_cfg_i[bank].erasure.flag_beats - FB_W'(1));
        bank_word_last_q[bank] <= FLAG_W'(bank_words - WORDS_W'(1));
        bank_word_restart_q[bank] <= FLAG_W'(bank_words - bank_commit_words);
        bank_word_commit_q[bank] <= FLAG_W'(bank_commit_words);
      end
    end
  end

  assign beat_lanes = bank_lanes_q[beat_bank];
  assign beat_mb_last = bank_mb_last_q[beat_bank];
  assign beat_bpr_last = bank_bpr_last_q[beat_bank];
  assign beat_sliding = bank_sliding_q[beat_bank];
  assign beat_restart = bank_restart_q[beat_bank];
  assign beat_room = bank_room_q[beat_bank];
  assign beat_flagged = bank_flagged_q[beat_bank];
  assign beat_flag_last = bank_flag_last_q[beat_bank];
  assign beat_word_last = bank_word_last_q[beat_bank];
  assign beat_word_restart = bank_word_restart_q[beat_bank];
  assign beat_word_commit = bank_word_commit_q[beat_bank];

  // detector formation
  assign beat_raw = slice_ingest_beat.lanes & beat_lanes;
  // padded to a power of two, so a position never reads past the rows
  always_comb begin
    raw_padded = '0;
    for (int row = 0; row < MB_MAX; row++) begin
      raw_padded[row] = raw_q[row];
    end
  end

  assign beat_detector = count_beat.first_round ? beat_raw : (beat_raw ^ raw_padded[count_beat.position]);
  assign beat_detector_zero = (beat_detector == '0);
  assign beat_zero = beat_flag || beat_detector_zero;

  // position in the window
  // In a bank with flag beats a round ends on its last flag beat and a window on
  // its last flag word. Detector beats of such a bank never end a window.
  assign beat_row = count_beat.beat;
  assign beat_word = count_beat.word;
  assign beat_flag = count_beat.flag_phase;
  assign beat_final = beat_flagged ? (beat_flag && (beat_word == beat_word_last))
                                   : (MB_W'(beat_row) == beat_mb_last);
  assign position_last = (MB_W'(count_beat.position) == beat_bpr_last);
  assign flag_last = (count_beat.flag == beat_flag_last);
  assign round_last = beat_flag ? flag_last : (position_last && !beat_flagged);
  assign beat_middle = frame_open && beat_sliding && beat_final && !slice_ingest_last;
  assign beat_closes = slice_ingest_last || (beat_final && !beat_middle);
  assign beat_good = slice_ingest_last && beat_final;

  // wait for the other buffer
  // A beat that ends a middle or a later window waits for the other buffer. In a
  // later window that buffer is released only after the carry into this one has
  // been written, so its release also marks the window complete.
  assign beat_needs_window = frame_open && beat_sliding && beat_final
                             && (!slice_ingest_last || later_window_q);
  assign window_wait = beat_needs_window && window_busy_q[next_window_q];

  // wait for the flag copy
  // A beat that hands the window to the decoder waits until the retained flag
  // words are in place. Under the arrival rule of sliding mode the copy is long
  // finished by then, so this only holds a stream that breaks the rule.
  assign copy_wait = copy_active && (beat_middle || beat_good);

  // admission gate for a job's last beat
  // An idle core always admits, so a deadline below the job bound yields
  // timeouts instead of holding the stream for ever.
  // The room is the deadline less the job time of the bank, negative when the job
  // time alone exceeds the deadline.
  assign gate_open = (core_ingest_remaining_i == '0)
                     || (!beat_room[GATE_W-1] && (GATE_W'(core_ingest_remaining_i) <= beat_room));

  // framing rules
  assign beat_present = slice_ingest_valid;
  assign flush = regfile_ingest_flush_i;

  always_comb begin
    start_candidate = 1'b0;
    rule_a = 1'b0;
    rule_b = 1'b0;
    unique case (state_q)
      FRAME_OPEN: begin
        rule_a = (beat_user.round == '0) && (beat_user.tag != job_tag_q);
        rule_b = !rule_a && ((beat_user.round != count_q.round) || (beat_user.tag != job_tag_q));
      end
      FRAME_DISCARD: begin
        start_candidate = (beat_user.round == '0) && (!tag_seen_q || (beat_user.tag != job_tag_q));
      end
      default: begin
        start_candidate = (beat_user.round == '0);
      end
    endcase
  end

  assign start_allowed = regfile_ingest_enable_i && !window_busy_q[next_window_q]
                         && (!beat_closes || gate_open);
  assign start_fire = beat_present && !flush && start_candidate && start_allowed;
  assign take_open = beat_present && !flush && frame_open && !rule_a && !rule_b
                     && (!beat_closes || gate_open) && !window_wait && !copy_wait;
  assign take_beat = start_fire || take_open;
  assign drop_beat = beat_present && !flush
                     && ((frame_open && rule_b) || (!frame_open && !start_candidate));
  assign beat_accept = take_beat || drop_beat;
  assign ingest_slice_ready = beat_accept;

  assign middle_fire = take_open && beat_middle;
  assign claim = start_fire || middle_fire;
  assign overrun_fire = beat_present && !flush && !rule_a && !rule_b && window_wait && later_window_q
                        && !overrun_seen_q;

  // frame state
  always_comb begin
    state_en = 1'b0;
    state_d  = state_q;
    if (flush) begin
      state_en = 1'b1;
      state_d  = frame_open ? FRAME_DISCARD : FRAME_IDLE;
    end else if (beat_present && frame_open && rule_a) begin
      state_en = 1'b1;
      state_d  = FRAME_IDLE;
    end else if (take_beat && !beat_closes) begin
      state_en = 1'b1;
      state_d  = FRAME_OPEN;
    end else if (beat_accept) begin
      state_en = 1'b1;
      state_d  = slice_ingest_last ? FRAME_IDLE : FRAME_DISCARD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FRAME_IDLE;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  // beat counters
  always_comb begin
    count_d = count_beat;
    if (beat_middle) begin
      count_d.beat = beat_restart;
      count_d.word = beat_word_restart;
    end else if (beat_flag) begin
      count_d.word = count_beat.word + FLAG_W'(1);
    end else begin
      count_d.beat = count_beat.beat + ROW_W'(1);
    end

    if (round_last) begin
      count_d.position = '0;
      count_d.flag = '0;
      count_d.flag_phase = 1'b0;
      count_d.round = count_beat.round + ROUND_W'(1);
      // index 0 marks the first round of an attempt only, so 7 is followed by 1
      if (count_beat.round == ROUND_LAST) begin
        count_d.round = ROUND_W'(1);
      end
      count_d.first_round = 1'b0;
    end else if (beat_flag) begin
      count_d.flag = count_beat.flag + FLAG_W'(1);
    end else if (position_last) begin
      count_d.position   = '0;
      count_d.flag_phase = 1'b1;
    end else begin
      count_d.position = count_beat.position + ROW_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= FRAME_COUNT_START;
    end else if (take_beat) begin
      count_q <= count_d;
    end
  end

  // job identity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_tag_q  <= '0;
      job_bank_q <= 1'b0;
      tag_seen_q <= 1'b0;
    end else if (start_fire) begin
      job_tag_q  <= beat_user.tag;
      job_bank_q <= store_active_bank_i;
      tag_seen_q <= 1'b1;
    end
  end

  // window of the attempt
  // A middle close hands over the current buffer and claims the other one, as
  // a start does, so next_window_q is always the buffer not being filled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_window_q   <= 1'b0;
      next_window_q  <= 1'b0;
      later_window_q <= 1'b0;
    end else if (claim) begin
      job_window_q   <= next_window_q;
      next_window_q  <= !next_window_q;
      later_window_q <= middle_fire;
    end
  end

  assign take_window = frame_open ? job_window_q : next_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_seen_q <= 1'b0;
    end else if (claim || overrun_fire) begin
      overrun_seen_q <= overrun_fire;
    end
  end

  // zero flags
  assign job_zero_d = (start_fire || job_zero_q) && beat_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_zero_q <= 1'b1;
    end else if (take_beat) begin
      job_zero_q <= job_zero_d || middle_fire;
    end
  end

  assign carry_data_zero = (core_ingest_carry_i.data == '0);
  assign take_carry_zero = !frame_open || carry_zero_q[job_window_q];

  // window ownership
  always_comb begin
    window_busy_d = window_busy_q;
    if (core_ingest_release_i.valid) begin
      window_busy_d[core_ingest_release_i.window] = 1'b0;
    end
    if (claim) begin
      window_busy_d[next_window_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_busy_q <= '0;
    end else if (claim || core_ingest_release_i.valid) begin
      window_busy_q <= window_busy_d;
    end
  end

  // window buffers
  // A claim clears the whole buffer, so rows past MB and rows never reached by
  // a short job read as zero. The carry and ingest write disjoint rows of the
  // buffer being filled, both in the same cycle if they meet.
  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    logic window_claim;
    logic window_carry;

    assign window_claim = claim && (next_window_q == WIN_W'(window));
    assign window_carry = core_ingest_carry_i.valid && (core_ingest_carry_i.window == WIN_W'(window));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carry_zero_q[window] <= 1'b1;
      end else if (window_claim || window_carry) begin
        carry_zero_q[window] <= window_claim || (carry_zero_q[window] && carry_data_zero);
      end
    end

    for (genvar row = 0; row < MB_MAX; row++) begin : g_row
      logic       row_take;
      logic       row_carry;
      lane_mask_t row_data;

      assign row_take  = take_beat && !beat_flag && (take_window == WIN_W'(window))
                         && (beat_row == ROW_W'(row));
      assign row_carry = window_carry && (core_ingest_carry_i.row == ROW_W'(row));
      assign row_data = row_take ? beat_detector : (row_carry ? core_ingest_carry_i.data : '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          window_q[window][row] <= '0;
        end else if (window_claim || row_take || row_carry) begin
          window_q[window][row] <= row_data;
        end
      end
    end
  end

  assign ingest_core_syndrome_o = window_q;

  // previous round, raw
  always_ff @(posedge clk_i) begin
    if (take_beat && !beat_flag) begin
      raw_q[count_beat.position] <= beat_raw;
    end
  end

  // flag words
  // The copy writes the words below (W-C)*FB of the buffer being filled, and flag
  // beats of the new rounds write the words from there up.
  for (genvar window = 0; window < WINDOWS; window++) begin : g_flag_window
    for (genvar word = 0; word < FW_MAX; word++) begin : g_word
      logic word_take;
      logic word_copy;

      assign word_take = take_beat && beat_flag && (take_window == WIN_W'(window))
                         && (beat_word == FLAG_W'(word));
      assign word_copy = copy_active && (copy_window_q == WIN_W'(window))
                         && (copy_write_q == FLAG_W'(word));

      always_ff @(posedge clk_i) begin
        if (word_take || word_copy) begin
          flags_q[window][word] <= word_take ? slice_ingest_beat.lanes : copy_data;
        end
      end
    end
  end

  assign ingest_core_flags_o = flags_q;

  // retained flag words of a sliding window
  // The copy starts when the beat that ends a middle window is taken and moves
  // one word a cycle from the finished buffer into the next one. A frame-error
  // close stops it, because that window is never decoded.
  always_comb begin
    copy_source_padded = '0;
    for (int word = 0; word < FW_MAX; word++) begin
      copy_source_padded[word] = flags_q[!copy_window_q][word];
    end
  end

  assign copy_data = copy_source_padded[copy_read_q];
  assign copy_active = (copy_remaining_q != '0);
  assign copy_en = middle_fire || close_valid || copy_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_remaining_q <= '0;
      copy_read_q <= '0;
      copy_write_q <= '0;
      copy_window_q <= 1'b0;
    end else if (copy_en) begin
      if (middle_fire) begin
        copy_remaining_q <= beat_word_restart;
        copy_read_q <= beat_word_commit;
        copy_write_q <= '0;
        copy_window_q <= next_window_q;
      end else if (close_valid) begin
        copy_remaining_q <= '0;
      end else begin
        copy_remaining_q <= copy_remaining_q - FLAG_W'(1);
        copy_read_q <= copy_read_q + FLAG_W'(1);
        copy_write_q <= copy_write_q + FLAG_W'(1);
      end
    end
  end

  // attempt close and middle hand-off
  assign close_taken = take_beat && beat_closes;
  assign close_valid = close_taken
                       || (frame_open && (flush || (beat_present && rule_a) || drop_beat));
  assign close_error = !(close_taken && beat_good);
  assign desc_push = close_valid || middle_fire;

  always_comb begin
    close_desc.tag = start_fire ? beat_user.tag : job_tag_q;
    close_desc.outcome = (close_taken && slice_ingest_last) ? beat_user.outcome : '0;
    close_desc.bank = start_fire ? store_active_bank_i : job_bank_q;
    close_desc.window = take_window;
    close_desc.frame_error = close_error && !middle_fire;
    close_desc.zero_syndrome = (take_beat ? job_zero_d : job_zero_q) && take_carry_zero;
    close_desc.middle = middle_fire;
  end

  // descriptors to the core
  // Every queued descriptor holds a window, so the queue never fills.
  imb_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(WINDOWS)
  ) u_desc_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_push),
      .push_ready_o(desc_push_ready),
      .push_data_i (close_desc),
      .pop_valid_o (ingest_core_desc_valid_o),
      .pop_ready_i (core_ingest_desc_ready_i),
      .pop_data_o  (ingest_core_desc_o),
      .count_o     (desc_count),
      .full_o      (desc_full)
  );

  // events
  assign ingest_store_bind_o.valid = start_fire;
  assign ingest_store_bind_o.bank = store_active_bank_i;

  assign ingest_decision_close_o.valid = close_valid;
  assign ingest_decision_close_o.window = close_desc.window;
  assign ingest_decision_close_o.bank = close_desc.bank;

  assign ingest_event_o.frame_error = close_valid && close_error;
  assign ingest_event_o.tag_gap = start_fire && tag_seen_q && (beat_user.tag != job_tag_q + TAG_W'(1));
  assign ingest_event_o.overrun = overrun_fire;
  assign ingest_event_o.busy = frame_open;

  logic unused_status;
  assign unused_status = ^{desc_push_ready, desc_count, desc_full, s_axis_tdata_i};

endmodule
