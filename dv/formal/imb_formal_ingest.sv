module imb_formal_ingest
  import imb_pkg::*;
#(
    parameter bit FLAGS = 1'b0
) (
    input logic                                      clk_i,
    input logic                                      s_axis_tvalid_i,
    input logic            [      AXIS_DATA_W-1:0]   s_axis_tdata_i,
    input logic            [          TUSER_W-1:0]   s_axis_tuser_i,
    input logic                                      s_axis_tlast_i,
    input logic                                      regfile_ingest_enable_i,
    input logic                                      regfile_ingest_flush_i,
    input bank_cfg_array_t                           free_cfg_i,
    input logic                                      store_active_bank_i,
    input logic                                      store_configured_i,
    input logic            [BANKS-1:0][CYCLES_W-1:0] store_job_cycles_i,
    input logic            [         CYCLES_W-1:0]   core_ingest_remaining_i,
    input logic                                      core_ingest_desc_ready_i,
    input window_event_t                             core_ingest_release_i,
    input carry_write_t                              core_ingest_carry_i
);

  localparam int unsigned CARRY_COUNT_W = MB_W;

  // framing fields of the commit rules; slots and tables are not read by ingest
  // Banks with flag beats are allowed with FLAGS only, because they take the
  // proof from about a minute to a quarter of an hour.
  function automatic logic bank_valid(bank_cfg_t cfg);
    logic ok;
    ok = (cfg.geometry.mb >= MB_W'(1)) && (cfg.geometry.mb <= MB_W'(MB_MAX))
         && (cfg.geometry.z >= Z_W'(2)) && (cfg.geometry.z <= Z_W'(Z_MAX))
         && (cfg.geometry.rounds >= MB_W'(1)) && (cfg.geometry.beats_per_round >= MB_W'(1))
         && ((int'(cfg.geometry.rounds) * int'(cfg.geometry.beats_per_round))
             == int'(cfg.geometry.mb));
    if (FLAGS) begin
      ok = ok && ((int'(cfg.geometry.rounds) * int'(cfg.erasure.flag_beats)) <= FW_MAX);
    end else begin
      ok = ok && (cfg.erasure.flag_beats == '0);
    end
    if (cfg.sliding.enable) begin
      ok = ok && (cfg.geometry.rounds >= MB_W'(2)) && (cfg.sliding.commit_rounds >= MB_W'(1))
           && (cfg.sliding.commit_rounds < cfg.geometry.rounds);
    end
    return ok;
  endfunction

  function automatic logic [CARRY_COUNT_W-1:0] carry_rows(bank_cfg_t cfg);
    return CARRY_COUNT_W'(int'(cfg.geometry.mb)
                          - int'(cfg.sliding.commit_rounds) * int'(cfg.geometry.beats_per_round));
  endfunction

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset is driven rather than assumed, so that every flop with a reset
  // starts from its reset value and the sweep before a proof can fold it.
  logic rst_ni;

  assign rst_ni = started_q;

  // configuration, constant over the whole trace
  bank_cfg_array_t cfg_last_q;

  always_ff @(posedge clk_i) begin
    cfg_last_q <= free_cfg_i;
  end

  always_comb begin
    assume (bank_valid(free_cfg_i[0]));
    assume (bank_valid(free_cfg_i[1]));
    if (started_q) begin
      assume (free_cfg_i == cfg_last_q);
    end
  end

  // unit under proof
  logic                               s_axis_tready;
  bank_event_t                        ingest_store_bind;
  job_desc_t                          ingest_core_desc;
  logic                               ingest_core_desc_valid;
  window_syndrome_t [    WINDOWS-1:0] ingest_core_syndrome;
  flag_words_t      [    WINDOWS-1:0] ingest_core_flags;
  close_event_t                       ingest_decision_close;
  ingest_event_t                      ingest_event;

  imb_ingest u_ingest (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .s_axis_tvalid_i         (s_axis_tvalid_i),
      .s_axis_tready_o         (s_axis_tready),
      .s_axis_tdata_i          (s_axis_tdata_i),
      .s_axis_tuser_i          (s_axis_tuser_i),
      .s_axis_tlast_i          (s_axis_tlast_i),
      .regfile_ingest_enable_i (regfile_ingest_enable_i),
      .regfile_ingest_flush_i  (regfile_ingest_flush_i),
      .store_cfg_i             (free_cfg_i),
      .store_active_bank_i     (store_active_bank_i),
      .store_configured_i      (store_configured_i),
      .store_job_cycles_i      (store_job_cycles_i),
      .ingest_store_bind_o     (ingest_store_bind),
      .core_ingest_remaining_i (core_ingest_remaining_i),
      .ingest_core_desc_o      (ingest_core_desc),
      .ingest_core_desc_valid_o(ingest_core_desc_valid),
      .core_ingest_desc_ready_i(core_ingest_desc_ready_i),
      .ingest_core_syndrome_o  (ingest_core_syndrome),
      .ingest_core_flags_o     (ingest_core_flags),
      .core_ingest_release_i   (core_ingest_release_i),
      .core_ingest_carry_i     (core_ingest_carry_i),
      .ingest_decision_close_o (ingest_decision_close),
      .ingest_event_o          (ingest_event)
  );

  // decoder model
  // The decoder takes a descriptor only with every window it took released,
  // releases only a window it holds, and writes the carry rows of a middle
  // window in order into the other buffer before releasing it.
  logic                     desc_take;
  logic [      WINDOWS-1:0] core_held_q;
  logic                     core_middle_q;
  logic                     core_window_q;
  logic                     core_bank_q;
  logic [CARRY_COUNT_W-1:0] carry_count_q;
  logic                     attempt_open_q;
  logic                     next_window_q;
  bank_cfg_t                core_cfg;
  lane_mask_t               core_lanes;

  assign desc_take = ingest_core_desc_valid && core_ingest_desc_ready_i;
  assign core_cfg = free_cfg_i[core_bank_q];

  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      core_lanes[lane] = (Z_W'(lane) < core_cfg.geometry.z);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_held_q <= '0;
      core_middle_q <= 1'b0;
      core_window_q <= 1'b0;
      core_bank_q <= 1'b0;
      carry_count_q <= '0;
      attempt_open_q <= 1'b0;
      next_window_q <= 1'b0;
    end else begin
      if (desc_take) begin
        core_held_q[ingest_core_desc.window] <= 1'b1;
        core_middle_q <= ingest_core_desc.middle;
        core_window_q <= ingest_core_desc.window;
        core_bank_q <= ingest_core_desc.bank;
        carry_count_q <= '0;
        attempt_open_q <= ingest_core_desc.middle;
        next_window_q <= !next_window_q;
      end else begin
        if (core_ingest_release_i.valid) begin
          core_held_q[core_ingest_release_i.window] <= 1'b0;
        end
        if (core_ingest_carry_i.valid) begin
          carry_count_q <= carry_count_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (core_ingest_desc_ready_i) begin
      assume (core_held_q == '0);
    end
    if (core_ingest_release_i.valid) begin
      assume (core_held_q[core_ingest_release_i.window]);
      if (core_middle_q) begin
        assume (carry_count_q == carry_rows(core_cfg));
      end
    end
    if (core_ingest_carry_i.valid) begin
      assume (core_middle_q && core_held_q[core_window_q]);
      assume (core_ingest_carry_i.window != core_window_q);
      assume (MB_W'(core_ingest_carry_i.row) == carry_count_q);
      assume (carry_count_q < carry_rows(core_cfg));
      assume ((core_ingest_carry_i.data & ~core_lanes) == '0);
    end
  end

  // syndrome of the presented descriptor's window
  bank_cfg_t  desc_cfg;
  logic       desc_syndrome_zero;
  logic       desc_lanes_clear;
  logic [WINDOWS-1:0] window_stable;
  window_syndrome_t [WINDOWS-1:0] syndrome_last_q;
  flag_words_t [WINDOWS-1:0] flags_last_q;

  assign desc_cfg = free_cfg_i[ingest_core_desc.bank];

  always_comb begin
    desc_syndrome_zero = 1'b1;
    desc_lanes_clear = 1'b1;
    for (int row = 0; row < MB_MAX; row++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (ingest_core_syndrome[ingest_core_desc.window][row][lane]) begin
          if (lane >= int'(desc_cfg.geometry.z)) begin
            desc_lanes_clear = 1'b0;
          end else if (row < int'(desc_cfg.geometry.mb)) begin
            desc_syndrome_zero = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    syndrome_last_q <= ingest_core_syndrome;
    flags_last_q <= ingest_core_flags;
  end

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      window_stable[window] = (ingest_core_syndrome[window] == syndrome_last_q[window])
                              && (ingest_core_flags[window] == flags_last_q[window]);
    end
  end

  // hand-off guarantees the decoder proofs assume
  always_comb begin
    if (rst_ni) begin
      assert (!ingest_core_desc_valid || (ingest_core_desc.window == next_window_q));
      assert (!(ingest_core_desc_valid && ingest_core_desc.middle)
              || (!ingest_core_desc.frame_error && (ingest_core_desc.outcome == '0)
                  && desc_cfg.sliding.enable));
      // a later window is handed over only once the window before it is finished
      assert (!(ingest_core_desc_valid && ingest_core_desc.middle) || (core_held_q == '0));
      assert (!(ingest_core_desc_valid && attempt_open_q && !ingest_core_desc.frame_error)
              || (core_held_q == '0));
      assert (!ingest_core_desc_valid || desc_lanes_clear);
      assert (!(ingest_core_desc_valid && !ingest_core_desc.frame_error)
              || (ingest_core_desc.zero_syndrome == desc_syndrome_zero));
    end
  end

  // a window held by the decoder does not change
  always_comb begin
    if (rst_ni && started_q) begin
      for (int window = 0; window < WINDOWS; window++) begin
        assert (!core_held_q[window] || window_stable[window]);
      end
    end
  end

  // flag beats and the flag copy
  logic             beat_flag_q;
  logic             beat_window_q;
  logic             carry_into_q;
  bank_cfg_t        beat_cfg;
  logic [FB_W-1:0]  beat_flags;
  int unsigned      beat_words;

  assign beat_cfg = free_cfg_i[u_ingest.beat_bank];
  assign beat_flags = beat_cfg.erasure.flag_beats;
  assign beat_words = int'(beat_cfg.geometry.rounds) * int'(beat_flags);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_flag_q <= 1'b0;
      beat_window_q <= 1'b0;
      carry_into_q <= 1'b0;
    end else begin
      beat_flag_q <= u_ingest.take_beat && u_ingest.beat_flag;
      beat_window_q <= u_ingest.take_window;
      carry_into_q <= core_ingest_carry_i.valid
                      && (core_ingest_carry_i.window == u_ingest.take_window);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // a round is BPR detector beats and FB flag beats
      assert (!(u_ingest.slice_ingest_valid && u_ingest.beat_flagged)
              || ((int'(u_ingest.beat_flag_last) + 1 == int'(beat_flags))
                  && (int'(u_ingest.beat_word_last) + 1 == beat_words)));
      assert (!u_ingest.slice_ingest_valid || (u_ingest.beat_flagged == (beat_flags != '0)));
      assert (!u_ingest.beat_flag || u_ingest.beat_flagged);
      assert (!(u_ingest.take_beat && u_ingest.beat_flag)
              || (u_ingest.beat_word <= u_ingest.beat_word_last));
      // the copy ends before the hand-off and never meets a flag beat
      assert (!(u_ingest.desc_push && !u_ingest.close_desc.frame_error && u_ingest.copy_active)
              || (u_ingest.copy_window_q != u_ingest.close_desc.window));
      assert (!(u_ingest.copy_active && u_ingest.take_beat && u_ingest.beat_flag)
              || ((u_ingest.take_window == u_ingest.copy_window_q)
                  && (u_ingest.beat_word != u_ingest.copy_write_q)));
    end
  end

  // a flag beat leaves the syndrome buffer as it was
  always_comb begin
    if (rst_ni && started_q && beat_flag_q && !carry_into_q) begin
      assert (ingest_core_syndrome[beat_window_q] == syndrome_last_q[beat_window_q]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (desc_take && attempt_open_q && !ingest_core_desc.frame_error
             && !ingest_core_desc.middle);
      cover (desc_take && attempt_open_q && ingest_core_desc.middle);
      cover (ingest_event.overrun);
      cover (desc_take && !ingest_core_desc.frame_error && (desc_cfg.erasure.flag_beats != '0)
             && (ingest_core_flags[ingest_core_desc.window] != '0));
      cover (u_ingest.copy_active && (u_ingest.copy_data != '0));
    end
  end

endmodule
