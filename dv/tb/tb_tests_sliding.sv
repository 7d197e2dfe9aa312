package tb_tests_sliding_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_sliding_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_ports_pkg::tb_tests_ports;

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] CMD_FLUSH = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;
  localparam logic [31:0] IRQ_ALL = 32'h3F;
  localparam int unsigned LATENCY_LIMIT = 448;
  localparam int unsigned ROUND_PERIOD = 64;
  localparam int unsigned DEADLINE_MAX = 4095;
  localparam int unsigned COUNT_DECISIONS = 0;
  localparam int unsigned COUNT_FRAME_ERRORS = 3;
  localparam int unsigned COUNT_TIMEOUTS = 4;

  class tb_tests_sliding;

    static int unsigned tag = 0;

    static function bit full_size_build();
      return MB_MAX >= 8 && NB_MAX >= 24 && Z_MAX >= 64 && SLOTS >= 12;
    endfunction

    static task automatic start(input tb_sliding_code code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_scoreboard_state::clear_received();
      tb_slide::configure(code);
    endtask

    static function tb_attempt next_attempt(input tb_sliding_code code, input attempt_kind_e kind,
                                            input int unsigned middle_windows);
      tb_attempt attempt;
      attempt = tb_slide::new_attempt(code, tag, kind, middle_windows, 16'(rand32()));
      tag = (tag + 1) & 8'hFF;
      return attempt;
    endfunction

    static function string attempt_text(input tb_attempt attempt);
      return $sformatf("attempt tag %0d (%0d windows, %0d beats)", attempt.tag, attempt.windows, attempt.beats);
    endfunction

    // middle windows closed by the first count beats
    static function int unsigned windows_closed(input tb_attempt attempt, input int unsigned count);
      int unsigned closed;
      closed = 0;
      for (int k = 0; k < count && k < attempt.beats; k++) begin
        if (attempt.ends_window(k)) closed++;
      end
      return closed;
    endfunction

    static task automatic check_open(input string label, input bit expected);
      logic [31:0] value;
      tb_lib::read_reg(REG_STATUS, value);
      if (value[3] !== expected)
        tb_error($sformatf("%s: STATUS.job_open %0d, expected %0d", label, value[3], expected));
    endtask

    static task automatic check_windows(input string label, input int unsigned windows);
      logic [31:0] value;
      tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
      tb_lib::read_reg(REG_STAT_WINDOWS, value);
      if (value !== windows) tb_error($sformatf("%s: STAT_WINDOWS %0d, expected %0d", label, value, windows));
    endtask

    // one beat every round period from the first on, as the factory sends rounds of one beat
    static task automatic send_at_rate(input tb_attempt attempts[$], output longint unsigned ends[$],
                                       output int unsigned end_beats[$]);
      longint unsigned first;
      int unsigned index;
      bit ok;
      ends.delete();
      end_beats.delete();
      first = tb_aggregator_state::cycle + 2;
      index = 0;
      foreach (attempts[number]) begin
        for (int k = 0; k < attempts[number].beats; k++) begin
          while (tb_aggregator_state::cycle < first + index * ROUND_PERIOD) @(tb_clock::tick);
          tb_stream::present(attempts[number].data[k], attempts[number].user[k], attempts[number].last[k]);
          tb_stream::wait_accept(0, ok);
          if (attempts[number].ends_window(k)) begin
            ends.push_back(tb_clock::cycle);
            end_beats.push_back(index);
          end
          index++;
        end
      end
    endtask

    // every window-ending beat accepted exactly spacing cycles after the one before, the other beats
    // of each window sent back to back right after the previous ending beat
    static task automatic send_window_time(input tb_attempt attempts[$], input int unsigned spacing,
                                           output longint unsigned ends[$]);
      int unsigned id;
      bit pending;
      bit ok;
      longint unsigned previous;
      ends.delete();
      pending = 1'b0;
      previous = 0;
      foreach (attempts[number]) begin
        for (int k = 0; k < attempts[number].beats; k++) begin
          if (!attempts[number].ends_window(k)) begin
            id = tb_stream::push(attempts[number].data[k], attempts[number].user[k], attempts[number].last[k], 0);
            pending = 1'b1;
          end else begin
            if (pending) tb_stream::wait_done(id, 0, ok);
            pending = 1'b0;
            if (ends.size() != 0) begin
              while (tb_clock::cycle + 1 < previous + spacing) @(tb_clock::tick);
            end
            tb_stream::present(attempts[number].data[k], attempts[number].user[k], attempts[number].last[k]);
            tb_stream::wait_accept(0, ok);
            previous = tb_clock::cycle;
            ends.push_back(previous);
          end
        end
      end
    endtask

    static task automatic check_latency(input string label, input tb_attempt attempts[$], input int unsigned bound,
                                        output int unsigned worst);
      int unsigned latency;
      worst = 0;
      if (tb_latency_state::measured != attempts.size())
        tb_error($sformatf("%s: %0d of %0d attempts measured", label, tb_latency_state::measured, attempts.size()));
      foreach (tb_latency_state::latency[index]) begin
        latency = tb_latency_state::latency[index];
        if (index < attempts.size() && latency > LATENCY_LIMIT)
          tb_error($sformatf("%s: %s decided %0d cycles after its last beat, limit %0d", label,
                             attempt_text(attempts[index]), latency, LATENCY_LIMIT));
        if (index < attempts.size() && latency > bound)
          tb_error($sformatf("%s: %s decided %0d cycles after its last beat, above J(b) = %0d", label,
                             attempt_text(attempts[index]), latency, bound));
        if (latency > worst) worst = latency;
      end
    endtask

    // full size, W 8, C 6, cap 32, attempts that never converge, one round of one beat every 64 cycles
    static task automatic test_latency();
      tb_sliding_code code;
      tb_attempt attempts[$];
      longint unsigned ends[$];
      int unsigned end_beats[$];
      int unsigned middle[$];
      int unsigned long_latency[$];
      int unsigned worst;
      int unsigned short_worst;
      int unsigned length;
      int unsigned step;

      if (!full_size_build()) begin
        tb_error("sliding latency: needs the full-size build");
        return;
      end
      middle = '{0, 1, 2, 3, 5};
      code = sliding_full_code(6, 32);
      start(code);
      tb_latency_state::clear();
      foreach (middle[index]) begin
        attempts.push_back(next_attempt(code, ATTEMPT_STUCK, middle[index]));
        tb_slide::expect_attempt(attempts[index]);
      end
      send_at_rate(attempts, ends, end_beats);
      tb_lib::drain(5000);
      check_latency("sliding latency", attempts, code.job_cycles(), worst);
      long_latency = tb_latency_state::latency;
      tb_info($sformatf("sliding latency: worst %0d cycles over %0d attempts (limit %0d, J(b) %0d, T(b) %0d)", worst,
                        tb_latency_state::measured, LATENCY_LIMIT, code.job_cycles(), code.window_cycles()));

      // the same chains at cap 24: every decision comes 8 iterations sooner
      code = sliding_full_code(6, 24);
      tb_slide::load(code);
      tb_lib::commit(1'b0);
      tb_latency_state::clear();
      attempts.delete();
      foreach (middle[index]) begin
        attempts.push_back(next_attempt(code, ATTEMPT_STUCK, middle[index]));
        tb_slide::expect_attempt(attempts[index]);
      end
      send_at_rate(attempts, ends, end_beats);
      tb_lib::drain(5000);
      check_latency("sliding latency, cap 24", attempts, code.job_cycles(), short_worst);
      if (error_count != 0) return;

      step = max2(code.mb, PIPE_DEPTH);
      length = (long_latency[0] - tb_latency_state::latency[0]) / 8;
      foreach (long_latency[index]) begin
        if (long_latency[index] - tb_latency_state::latency[index] != 8 * step)
          tb_error($sformatf("sliding latency: %s took %0d cycles at cap 32 and %0d at cap 24, expected %0d apart",
                             attempt_text(attempts[index]), long_latency[index], tb_latency_state::latency[index],
                             8 * step));
      end
      tb_info($sformatf("sliding latency: iteration length %0d cycles (%0d expected), worst %0d cycles at cap 24",
                        length, step, short_worst));
    endtask

    // one window every C rounds at one round every 64 cycles, then window-ending beats T(b) apart
    static task automatic test_period();
      tb_sliding_code code;
      tb_attempt attempts[$];
      longint unsigned ends[$];
      int unsigned end_beats[$];
      int unsigned middle[$];
      int unsigned windows;
      int unsigned worst;
      int unsigned spacing;

      if (!full_size_build()) begin
        tb_error("sliding period: needs the full-size build");
        return;
      end
      code = sliding_full_code(6, 32);
      start(code);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_throughput_state::clear();
      tb_latency_state::clear();
      tb_aggregator_state::clear_stats();

      middle = '{0, 2, 1, 3, 4};
      windows = 0;
      foreach (middle[index]) begin
        attempts.push_back(next_attempt(code, ATTEMPT_STUCK, middle[index]));
        tb_slide::expect_attempt(attempts[index]);
        windows += middle[index] + 1;
      end
      send_at_rate(attempts, ends, end_beats);
      tb_lib::drain(5000);
      tb_throughput_state::report();
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("sliding period: the aggregator stalled for %0d cycles (worst beat %0d)",
                           tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      for (int index = 1; index < ends.size(); index++) begin
        if (ends[index] - ends[index-1] != (end_beats[index] - end_beats[index-1]) * ROUND_PERIOD)
          tb_error($sformatf("sliding period: window-ending beat %0d accepted %0d cycles after the one before, sent %0d",
                             end_beats[index], ends[index] - ends[index-1],
                             (end_beats[index] - end_beats[index-1]) * ROUND_PERIOD));
      end
      if (tb_throughput_state::jobs != attempts.size() || tb_throughput_state::decisions != attempts.size())
        tb_error($sformatf("sliding period: %0d attempts and %0d decisions, expected %0d",
                           tb_throughput_state::jobs, tb_throughput_state::decisions, attempts.size()));
      check_latency("sliding period", attempts, code.job_cycles(), worst);
      tb_lib::cycles(4);
      tb_slide::check_window_counters("sliding period", windows, 0);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, IRQ_OVERRUN);
      tb_info($sformatf("sliding period: %0d windows, one every %0d cycles, worst latency %0d", windows,
                        code.commit_rounds * ROUND_PERIOD, worst));

      // at the arrival rule's limit no beat that ends a window waits: if one did, the burst behind it
      // would fill the input slice and stall the aggregator
      spacing = code.window_cycles();
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_throughput_state::clear();
      tb_latency_state::clear();
      tb_aggregator_state::clear_stats();
      attempts.delete();
      middle = '{1, 3, 0, 2};
      windows = 0;
      foreach (middle[index]) begin
        attempts.push_back(next_attempt(code, ATTEMPT_STUCK, middle[index]));
        tb_slide::expect_attempt(attempts[index]);
        windows += middle[index] + 1;
      end
      send_window_time(attempts, spacing, ends);
      tb_lib::drain(5000);
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("sliding period at T(b) = %0d: the aggregator stalled for %0d cycles (worst beat %0d)",
                           spacing, tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      for (int index = 1; index < ends.size(); index++) begin
        if (ends[index] - ends[index-1] != spacing)
          tb_error($sformatf("sliding period: window-ending beat %0d accepted %0d cycles after the one before, not %0d",
                             index, ends[index] - ends[index-1], spacing));
      end
      check_latency("sliding period at T(b)", attempts, code.job_cycles(), worst);
      tb_lib::cycles(4);
      tb_slide::check_window_counters("sliding period at T(b)", windows, 0);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, IRQ_OVERRUN);
      tb_info($sformatf("sliding period: %0d windows with ending beats %0d cycles apart, worst latency %0d", windows,
                        spacing, worst));
    endtask

    // flush at points through an attempt, rounds 8 (index 1) and on included
    static task automatic test_flush();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt good;
      int unsigned commit_rounds[7] = '{1, 1, 1, 1, 2, 2, 2};
      int unsigned middle[7] = '{8, 8, 8, 8, 4, 4, 4};
      int unsigned taken[7] = '{1, 3, 8, 9, 4, 8, 9};
      int unsigned windows;
      int unsigned spacing;
      string label;
      bit ok;

      code = sliding_small_code(1, 8);
      start(code);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      windows = 0;
      foreach (taken[index]) begin
        if (code.commit_rounds != commit_rounds[index]) begin
          code = sliding_small_code(commit_rounds[index], 8);
          tb_slide::load(code);
          tb_lib::commit(1'b0);
        end
        spacing = code.window_cycles();
        attempt = next_attempt(code, (index % 2 == 0) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, middle[index]);
        label = $sformatf("sliding flush, C %0d, %s, flush after %0d beats (round %0d, index %0d next)",
                          code.commit_rounds, attempt_text(attempt), taken[index], attempt.round_of(taken[index]),
                          round_index(attempt.round_of(taken[index])));
        tb_info(label);
        tb_expect::expect_beat(attempt.frame_error_beat(16'h0), BEAT_ALL);
        tb_slide::send_spaced(attempt, 0, taken[index], spacing, ok);
        tb_lib::cycles(spacing + 8);
        check_open({label, ", before the flush"}, 1'b1);
        tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        check_open({label, ", right behind the flush"}, 1'b0);
        windows += windows_closed(attempt, taken[index]);

        // the rest is dropped up to the attempt's TLAST
        tb_slide::send(attempt, taken[index], attempt.beats - taken[index], 0, ok);
        tb_lib::cycles(20);
        check_open({label, ", after its later beats"}, 1'b0);
        tb_lib::check_reg(REG_IRQ_STATUS, IRQ_FRAME_ERROR, IRQ_FRAME_ERROR | IRQ_OVERRUN);
        tb_lib::write_reg(REG_IRQ_STATUS, IRQ_FRAME_ERROR);

        good = next_attempt(code, ATTEMPT_ZERO, 1);
        tb_slide::expect_attempt(good);
        tb_slide::send_spaced(good, 0, good.beats, spacing, ok);
        tb_lib::drain(5000);
        windows += good.windows;
      end
      tb_lib::cycles(8);
      tb_slide::check_window_counters("sliding flush", windows, 0);
      tb_slide::check_counter("sliding flush", COUNT_DECISIONS, 2 * $size(taken));
      tb_slide::check_counter("sliding flush", COUNT_FRAME_ERRORS, $size(taken));

      // flush while decoding, with the ending beat of window 2 waiting for the carry; the windows
      // counted then depend on timing, so only the decisions are checked
      attempt = next_attempt(code, ATTEMPT_RANDOM, 4);
      label = $sformatf("sliding flush, C %0d, %s, flush with window 2 waiting", code.commit_rounds,
                        attempt_text(attempt));
      tb_info(label);
      tb_expect::expect_beat(attempt.frame_error_beat(16'h0), BEAT_ALL);
      tb_slide::send(attempt, 0, attempt.window_end(2) + 1, 0, ok);
      tb_lib::write_reg(REG_CMD, CMD_FLUSH);
      tb_slide::send(attempt, attempt.window_end(2) + 1, attempt.beats, 0, ok);
      good = next_attempt(code, ATTEMPT_ZERO, 2);
      tb_slide::expect_attempt(good);
      tb_slide::send(good, 0, good.beats, 0, ok);
      tb_lib::drain(5000);
      check_open({label, ", at the end"}, 1'b0);
    endtask

    // reset at points through an attempt: no decision from it, and its later beats are dropped
    static task automatic test_reset();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt good;
      int unsigned commit_rounds[5] = '{1, 1, 1, 2, 1};
      int unsigned middle[5] = '{8, 8, 8, 4, 6};
      int unsigned taken[5] = '{1, 8, 9, 4, 5};
      bit spaced[5] = '{1'b1, 1'b1, 1'b1, 1'b1, 1'b0};
      int unsigned spacing;
      string label;
      bit ok;

      foreach (taken[index]) begin
        code = sliding_small_code(commit_rounds[index], 8);
        spacing = code.window_cycles();
        start(code);
        attempt = next_attempt(code, (index % 2 == 0) ? ATTEMPT_RANDOM : ATTEMPT_ZERO, middle[index]);
        label = $sformatf("sliding reset, C %0d, %s, reset after %0d beats%s (round %0d, index %0d next)",
                          code.commit_rounds, attempt_text(attempt), taken[index],
                          spaced[index] ? "" : " sent back to back", attempt.round_of(taken[index]),
                          round_index(attempt.round_of(taken[index])));
        tb_info(label);
        if (spaced[index]) tb_slide::send_spaced(attempt, 0, taken[index], spacing, ok);
        else tb_slide::send(attempt, 0, taken[index], 0, ok);
        tb_lib::cycles(rand_range(0, spacing));
        tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        tb_scoreboard_state::clear_received();

        tb_slide::configure(code);
        tb_slide::send(attempt, taken[index], attempt.beats - taken[index], 0, ok);
        tb_lib::cycles(20);
        check_open({label, ", after its later beats"}, 1'b0);
        if (tb_scoreboard_state::received.size() != 0)
          tb_error($sformatf("%s: %0d decisions after the reset, expected none", label,
                             tb_scoreboard_state::received.size()));

        good = next_attempt(code, ATTEMPT_ZERO, 1);
        tb_slide::expect_attempt(good);
        tb_slide::send_spaced(good, 0, good.beats, spacing, ok);
        tb_lib::drain(5000);
        tb_lib::cycles(8);
        if (tb_scoreboard_state::received.size() != 1)
          tb_error($sformatf("%s: %0d decisions after the reset, expected 1", label,
                             tb_scoreboard_state::received.size()));
        tb_slide::check_window_counters(label, good.windows, 0);
        tb_slide::check_counter(label, COUNT_DECISIONS, 1);
        tb_slide::check_counter(label, COUNT_FRAME_ERRORS, 0);
      end
    endtask

    // windows sent faster than T(b): each window after the first waits for the carry of the one
    // before, once an overrun, and nothing is lost
    static task automatic test_overrun();
      tb_sliding_code code;
      tb_attempt attempt;
      int unsigned middle[$];
      int unsigned windows;
      int unsigned overruns;
      int unsigned decisions;
      int unsigned beats;
      int unsigned accepted;
      int unsigned id;
      bit ok;

      code = sliding_small_code(1, 8);
      code.deadline = DEADLINE_MAX;
      start(code);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_IRQ_ENABLE, IRQ_OVERRUN);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      accepted = tb_aggregator_state::beats_accepted;
      windows = 0;
      overruns = 0;
      decisions = 0;
      beats = 0;

      // zero syndromes, every beat back to back
      middle = '{2, 3, 1, 4};
      foreach (middle[index]) begin
        attempt = next_attempt(code, ATTEMPT_ZERO, middle[index]);
        tb_info($sformatf("sliding overrun, C %0d, cap %0d, T(b) %0d, %s back to back", code.commit_rounds,
                          code.iter_cap, code.window_cycles(), attempt_text(attempt)));
        tb_slide::expect_attempt(attempt);
        id = tb_slide::push(attempt, 0, attempt.beats, 0);
        windows += attempt.windows;
        overruns += middle[index];
        beats += attempt.beats;
        decisions++;
      end
      tb_stream::wait_done(id, 20000, ok);
      if (!ok) tb_error("sliding overrun: the last beat was never accepted");
      tb_lib::drain(5000);
      tb_lib::cycles(8);
      tb_lib::check_reg(REG_STAT_OVERRUNS, 32'h0, '1);
      tb_slide::check_window_counters("sliding overrun, zero syndromes", windows, overruns);
      tb_lib::check_reg(REG_IRQ_STATUS, IRQ_OVERRUN, IRQ_OVERRUN);
      if (tb_probe::dut.irq !== 1'b1) tb_error("sliding overrun: irq_o low with an overrun pending and enabled");
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_OVERRUN);
      tb_lib::cycles(3);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, IRQ_OVERRUN);
      if (tb_probe::dut.irq !== 1'b0) tb_error("sliding overrun: irq_o high after the overrun was cleared");

      // random syndromes at cap 8 and C 2, T(b) far above the few cycles between windows
      code = sliding_small_code(2, 8);
      code.deadline = DEADLINE_MAX;
      tb_slide::load(code);
      tb_lib::commit(1'b0);
      middle = '{1, 2, 3, 2, 1};
      foreach (middle[index]) begin
        attempt = next_attempt(code, (index == 3) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, middle[index]);
        tb_info($sformatf("sliding overrun, C %0d, cap %0d, T(b) %0d, %s back to back", code.commit_rounds,
                          code.iter_cap, code.window_cycles(), attempt_text(attempt)));
        tb_slide::expect_attempt(attempt);
        id = tb_slide::push(attempt, 0, attempt.beats, 0);
        windows += attempt.windows;
        overruns += middle[index];
        beats += attempt.beats;
        decisions++;
      end
      tb_stream::wait_done(id, 20000, ok);
      if (!ok) tb_error("sliding overrun: the last beat was never accepted");
      tb_lib::drain(5000);
      tb_lib::cycles(8);
      tb_slide::check_window_counters("sliding overrun, random syndromes", windows, overruns);
      tb_slide::check_counter("sliding overrun", COUNT_DECISIONS, decisions);
      tb_slide::check_counter("sliding overrun", COUNT_TIMEOUTS, 0);
      tb_lib::check_reg(REG_IRQ_STATUS, IRQ_OVERRUN, IRQ_OVERRUN | IRQ_FRAME_ERROR);
      if (tb_aggregator_state::beats_accepted - accepted != beats)
        tb_error($sformatf("sliding overrun: %0d beats accepted, %0d sent", tb_aggregator_state::beats_accepted - accepted,
                           beats));

      // an ending beat with a wrong round index behind a decoding window is rule b, not an overrun
      code = sliding_small_code(1, 8);
      code.deadline = DEADLINE_MAX;
      tb_slide::load(code);
      tb_lib::commit(1'b0);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      attempt = next_attempt(code, ATTEMPT_RANDOM, 3);
      attempt.user[code.mb][TAG_W+ROUND_W-1:TAG_W] = ROUND_W'(round_index(attempt.round_of(code.mb)) + 1);
      tb_info($sformatf("sliding overrun, C %0d, %s back to back, round index %0d on the ending beat of window 1",
                        code.commit_rounds, attempt_text(attempt), round_index(attempt.round_of(code.mb)) + 1));
      tb_expect::expect_beat(attempt.frame_error_beat(16'h0), BEAT_ALL);
      id = tb_slide::push(attempt, 0, attempt.beats, 0);
      tb_stream::wait_done(id, 20000, ok);
      tb_lib::drain(5000);
      tb_lib::cycles(8);
      windows++;
      tb_slide::check_window_counters("sliding overrun, rule b on an ending beat", windows, overruns);
      tb_lib::check_reg(REG_IRQ_STATUS, IRQ_FRAME_ERROR, IRQ_OVERRUN | IRQ_FRAME_ERROR);
    endtask

    // decision stream stalled while attempts keep arriving
    static task automatic test_backpressure();
      tb_sliding_code code;
      tb_attempt attempt;
      int unsigned windows;
      int unsigned stalls;
      bit ok;

      code = sliding_small_code(1, 8);
      code.deadline = code.job_cycles() + 4;
      start(code);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_sequencer_state::mode = READY_STALLED;
      tb_aggregator_state::clear_stats();
      windows = 0;
      fork
        begin
          for (int index = 0; index < 14; index++) begin
            attempt = next_attempt(code, (index % 3 == 1) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, index % 4);
            tb_slide::expect_attempt(attempt);
            windows += attempt.windows;
            tb_slide::send(attempt, 0, attempt.beats, 0, ok);
          end
        end
        begin
          tb_lib::cycles(2500);
          if (tb_scoreboard_state::received.size() != 0)
            tb_error("sliding backpressure: a decision left while TREADY was low");
          stalls = tb_aggregator_state::stall_cycles;
          if (stalls < 1500)
            tb_error($sformatf("sliding backpressure: aggregator stalled for only %0d of 2500 cycles", stalls));
          if (tb_probe::dut.s_axis_tready !== 1'b0) tb_error("sliding backpressure: TREADY high after 2500 stalled cycles");
          tb_info($sformatf("sliding backpressure: aggregator stalled %0d cycles", stalls));
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);
      tb_lib::cycles(8);
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("sliding backpressure: %0d attempts timed out", tb_scoreboard_state::timeouts));
      check_windows("sliding backpressure", windows);
      tb_slide::check_counter("sliding backpressure", COUNT_DECISIONS, 14);
    endtask

    // the enable cleared in mid-attempt: the attempt runs to its end and the next one waits
    static task automatic test_disable();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt waiting;
      int unsigned cut;
      int unsigned spacing;
      int unsigned accepted;
      int unsigned windows;
      int unsigned id;
      string label;
      bit ok;

      windows = 0;
      for (int round = 0; round < 2; round++) begin
        code = sliding_small_code(round + 1, 8);
        spacing = code.window_cycles();
        if (round == 0) start(code);
        else begin
          tb_slide::load(code);
          tb_lib::commit(1'b0);
        end
        attempt = next_attempt(code, (round == 0) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, 4);
        cut = (round == 0) ? code.mb : code.mb + 1;
        label = $sformatf("sliding disable, C %0d, %s, enable cleared after %0d beats", code.commit_rounds,
                          attempt_text(attempt), cut);
        tb_info(label);
        tb_slide::expect_attempt(attempt);
        tb_slide::send_spaced(attempt, 0, cut, spacing, ok);
        tb_lib::set_enable(1'b0);
        check_open({label, ", with the enable clear"}, 1'b1);
        tb_slide::send_spaced(attempt, cut, attempt.beats - cut, spacing, ok);
        tb_lib::drain(5000);
        windows += attempt.windows;

        // only the two beats that the input slice holds are accepted
        waiting = next_attempt(code, ATTEMPT_ZERO, 1);
        accepted = tb_aggregator_state::beats_accepted;
        id = tb_slide::push(waiting, 0, waiting.beats, 0);
        tb_lib::cycles(100);
        check_open({label, ", next attempt presented"}, 1'b0);
        if (tb_aggregator_state::beats_accepted - accepted != 2)
          tb_error($sformatf("%s: %0d beats of the next attempt accepted with the enable clear, expected 2", label,
                             tb_aggregator_state::beats_accepted - accepted));
        if (tb_scoreboard_state::received.size() != 1)
          tb_error($sformatf("%s: %0d decisions, expected 1", label, tb_scoreboard_state::received.size()));
        tb_slide::expect_attempt(waiting);
        tb_lib::set_enable(1'b1);
        tb_stream::wait_done(id, 5000, ok);
        if (!ok) tb_error($sformatf("%s: the waiting attempt was not taken after the enable was set", label));
        tb_lib::drain(5000);
        windows += waiting.windows;
        tb_scoreboard_state::clear_received();
      end
      check_windows("sliding disable", windows);
    endtask

    // commit of a new bank with an attempt in flight: the attempt keeps its bank for all its windows
    static task automatic test_code_switch();
      tb_sliding_code old_code;
      tb_sliding_code new_code;
      tb_sliding_code window_code;
      tb_attempt attempt;
      tb_attempt next;
      logic [31:0] value;
      logic [31:0] previous_status;
      int unsigned cut;
      string label;
      bit error;
      bit ok;

      // C 1 with the check mask clear, then C 2 with every check masked
      old_code = sliding_small_code(1, 8);
      start(old_code);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      new_code = sliding_small_code(2, 8);
      new_code.check_mask = 16'hFFFF;
      attempt = tb_slide::new_attempt(old_code, tag, ATTEMPT_ZERO, 3, 16'h00F0);
      tag++;
      cut = attempt.window_end(1) + 1;
      label = $sformatf("sliding code switch, C 1 to C 2, %s, commit after %0d beats", attempt_text(attempt), cut);
      tb_info(label);
      tb_slide::expect_attempt(attempt);
      tb_slide::send_spaced(attempt, 0, cut, old_code.window_cycles(), ok);
      tb_slide::load(new_code);
      tb_lib::read_reg(REG_STATUS, previous_status);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error({label, ": commit refused"});
      tb_lib::cycles(MB_MAX + 8);
      tb_lib::read_reg(REG_STATUS, value);
      if (value[3] !== 1'b1 || value[1] !== 1'b1 || value[2] === previous_status[2])
        tb_error($sformatf("%s: STATUS %h, %h before the commit, expected the attempt open, the other bank active %s",
                           label, value, previous_status, "and the commit busy"));
      tb_slide::send_spaced(attempt, cut, attempt.beats - cut, old_code.window_cycles(), ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h1, 32'h7);
      next = tb_slide::new_attempt(new_code, tag, ATTEMPT_ZERO, 2, 16'h0010);
      tag++;
      tb_slide::expect_attempt(next);
      tb_slide::send_spaced(next, 0, next.beats, new_code.window_cycles(), ok);
      tb_lib::drain(5000);

      // sliding to window mode: under the new bank the first window-ending beat would be rule e
      old_code = new_code;
      window_code = sliding_small_code(2, 8);
      window_code.enable = 1'b0;
      attempt = next_attempt(old_code, ATTEMPT_ZERO, 2);
      cut = old_code.mb + 1;
      label = $sformatf("sliding code switch, sliding to window mode, %s, commit after %0d beats", attempt_text(attempt),
                        cut);
      tb_info(label);
      tb_slide::expect_attempt(attempt);
      tb_slide::send_spaced(attempt, 0, cut, old_code.window_cycles(), ok);
      tb_slide::load(window_code);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error({label, ": commit refused"});
      tb_lib::cycles(MB_MAX + 8);
      tb_slide::send_spaced(attempt, cut, attempt.beats - cut, old_code.window_cycles(), ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);
      next = next_attempt(window_code, ATTEMPT_ZERO, 0);
      tb_slide::expect_attempt(next);
      tb_slide::send(next, 0, next.beats, 0, ok);
      tb_lib::drain(5000);

      // window mode to sliding: the job that is open keeps window mode, so its first window-ending
      // beat without TLAST is rule e, and its later beats are dropped up to TLAST
      new_code = sliding_small_code(2, 8);
      attempt = next_attempt(new_code, ATTEMPT_ZERO, 1);
      label = $sformatf("sliding code switch, window mode to sliding, %s sent as one stream, commit after 1 beat",
                        attempt_text(attempt));
      tb_info(label);
      tb_expect::expect_beat(attempt.frame_error_beat(16'h0), BEAT_ALL);
      tb_slide::send(attempt, 0, 1, 0, ok);
      tb_slide::load(new_code);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error({label, ": commit refused"});
      tb_lib::cycles(MB_MAX + 8);
      tb_slide::send(attempt, 1, attempt.beats - 1, 0, ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);
      check_open({label, ", after its TLAST"}, 1'b0);
      next = next_attempt(new_code, ATTEMPT_ZERO, 2);
      tb_slide::expect_attempt(next);
      tb_slide::send_spaced(next, 0, next.beats, new_code.window_cycles(), ok);
      tb_lib::drain(5000);
    endtask

    // an access and a beat in the first cycle after a reset that cut an attempt of a sliding bank
    static task automatic test_first_cycle();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt first;
      logic [31:0] value;
      logic [31:0] sliding_word;
      logic [31:0] commit_mask;
      int unsigned id;
      string label;
      bit error;
      bit ok;

      code = sliding_small_code(2, 8);
      start(code);
      for (int round = 0; round < 4; round++) begin
        attempt = next_attempt(code, ATTEMPT_RANDOM, 2);
        id = tb_slide::push(attempt, 0, code.mb + 1, rand_range(0, 3));
        tb_lib::cycles(rand_range(0, 40));
        tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        tb_scoreboard_state::clear_received();
        first = next_attempt(code, ATTEMPT_ZERO, 1);
        tb_stream::present(first.data[0], first.user[0], first.last[0]);
        sliding_word = '0;
        commit_mask = '0;
        case (round)
          0: begin
            label = "sliding first cycle, CFG_SLIDING read";
            tb_apb::read(REG_CFG_SLIDING, value, error);
            if (error || value !== 32'h0) tb_error($sformatf("%s: %h with PSLVERR %0d, expected 0", label, value, error));
          end
          1: begin
            label = "sliding first cycle, CFG_SLIDING write";
            sliding_word = code.sliding_word();
            tb_apb::write(REG_CFG_SLIDING, sliding_word, error);
            if (error) tb_error({label, ": PSLVERR"});
          end
          2: begin
            label = "sliding first cycle, STAT_WINDOWS read";
            tb_apb::read(REG_STAT_WINDOWS, value, error);
            if (error || value !== 32'h0) tb_error($sformatf("%s: %h with PSLVERR %0d, expected 0", label, value, error));
          end
          default: begin
            label = "sliding first cycle, CFG_COMMIT_MASK write";
            commit_mask = code.commit_mask;
            tb_apb::write(REG_CFG_COMMIT_MASK, commit_mask, error);
            if (error) tb_error({label, ": PSLVERR"});
          end
        endcase
        tb_info(label);
        if (tb_tests_ports::last_setup_cycle != tb_tests_ports::reset_release_cycle)
          tb_error($sformatf("%s: setup phase %0d cycles after reset", label,
                             tb_tests_ports::last_setup_cycle - tb_tests_ports::reset_release_cycle));

        // reset values, and the beat waits for the first commit
        tb_lib::check_reg(REG_CFG_SLIDING, sliding_word, '1);
        tb_lib::check_reg(REG_CFG_COMMIT_MASK, commit_mask, '1);
        tb_lib::check_reg(REG_STAT_OVERRUNS, 32'h0, '1);
        tb_lib::check_reg(REG_STAT_WINDOWS, 32'h0, '1);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, '1);
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h1F);
        tb_stream::wait_accept(40, ok);
        if (ok) tb_error({label, ": a beat was taken before the first commit"});
        tb_slide::expect_attempt(first);
        fork
          tb_slide::configure(code);
          tb_stream::wait_accept(0, ok);
        join
        tb_slide::send_spaced(first, 1, first.beats - 1, code.window_cycles(), ok);
        tb_lib::drain(3000);
        tb_lib::cycles(8);
        tb_slide::check_window_counters(label, first.windows, 0);
      end
    endtask

    static function logic [63:0] timeout_beat(input tb_attempt attempt, input logic [15:0] outcome);
      return make_beat(attempt.tag, 1'b0, 1'b0, STATUS_TIMEOUT, 0, 0, 0, outcome);
    endfunction

    // deadline expiry: the final window of an attempt, and a short deadline on a buffer that a
    // middle window of an attempt closed by a frame error has just handed back
    static task automatic test_expiry();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt cut;
      tb_attempt other;
      tb_attempt good;
      logic [TUSER_W-1:0] user;
      int unsigned middle[$];
      int unsigned windows;
      int unsigned timeouts;
      int unsigned received;
      string label;
      bit ok;

      // the final window expires while it decodes; its middle windows count, it does not
      code = sliding_small_code(1, 8);
      code.deadline = 4;
      start(code);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      middle = '{1, 2, 3};
      windows = 0;
      timeouts = 0;
      foreach (middle[index]) begin
        attempt = next_attempt(code, ATTEMPT_RANDOM, middle[index]);
        tb_info($sformatf("sliding expiry, deadline %0d, %s", code.deadline, attempt_text(attempt)));
        tb_expect::expect_beat(timeout_beat(attempt, attempt.outcome), BEAT_ALL);
        tb_slide::send_spaced(attempt, 0, attempt.beats, code.window_cycles(), ok);
        tb_lib::drain(5000);
        windows += middle[index];
        timeouts++;
      end
      tb_lib::cycles(8);
      tb_slide::check_window_counters("sliding expiry", windows, 0);
      tb_slide::check_counter("sliding expiry", COUNT_TIMEOUTS, timeouts);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h10, 32'h14);

      // the first attempt is closed by rule b in window 1 while window 0 decodes, and the second starts
      // in the buffer that window 0 hands back and is closed by rule b at once, so that its deadline
      // can run out while window 0 is still finishing; each attempt yields exactly one decision
      code = sliding_small_code(2, 8);
      start(code);
      for (int deadline = 0; deadline <= 12; deadline++) begin
        code.deadline = deadline;
        tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
        tb_lib::commit(1'b0);
        tb_scoreboard_state::clear_received();
        cut = next_attempt(code, ATTEMPT_RANDOM, 2);
        other = next_attempt(code, ATTEMPT_RANDOM, 2);
        good = next_attempt(code, ATTEMPT_ZERO, 1);
        label = $sformatf("sliding expiry, deadline %0d, tag %0d cut by rule b in window 1, tag %0d in window 0",
                          deadline, cut.tag, other.tag);
        tb_info(label);
        tb_expect::expect_either(cut.frame_error_beat(16'h0), BEAT_ALL, timeout_beat(cut, 16'h0), BEAT_ALL);
        tb_expect::expect_either(other.frame_error_beat(16'h0), BEAT_ALL, timeout_beat(other, 16'h0), BEAT_ALL);
        tb_expect::expect_either(good.expected, BEAT_ALL, timeout_beat(good, good.outcome), BEAT_ALL);
        tb_slide::send(cut, 0, code.mb, 0, ok);
        user = cut.user[code.mb];
        user[TAG_W+ROUND_W-1:TAG_W] = ROUND_W'(round_index(cut.round_of(code.mb)) + 2);
        tb_stream::send(cut.data[code.mb], user, 1'b0, 0, ok);
        tb_slide::send(other, 0, 1, deadline % 3, ok);
        user = other.user[1];
        user[TAG_W+ROUND_W-1:TAG_W] = ROUND_W'(2);
        tb_stream::send(other.data[1], user, 1'b0, 0, ok);
        user[TAG_W+ROUND_W-1:TAG_W] = ROUND_W'(3);
        tb_stream::send(other.data[2], user, 1'b1, 0, ok);
        tb_slide::send(good, 0, good.beats, 0, ok);
        tb_lib::drain(5000);
        tb_lib::cycles(100);
        received = tb_scoreboard_state::received.size();
        if (received != 3) tb_error($sformatf("%s: %0d decisions, expected 3", label, received));
        if (error_count != 0) break;
      end
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "sliding_latency": test_latency();
        "sliding_period": test_period();
        "sliding_flush": test_flush();
        "sliding_reset": test_reset();
        "sliding_overrun": test_overrun();
        "sliding_backpressure": test_backpressure();
        "sliding_disable": test_disable();
        "sliding_code_switch": test_code_switch();
        "sliding_first_cycle": test_first_cycle();
        "sliding_expiry": test_expiry();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
