package tb_tests_gaps_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_sliding_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_osd_pkg::tb_tests_osd;

  localparam logic [31:0] CMD_FLUSH = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;
  localparam logic [31:0] IRQ_ALL = 32'h3F;
  localparam logic [31:0] IRQ_TIMEOUT = 32'h10;
  localparam int unsigned DEADLINE_MAX = 4095;
  localparam int unsigned COUNT_DECISIONS = 0;
  localparam int unsigned COUNT_ACCEPTS = 1;
  localparam int unsigned COUNT_CONVERGED = 2;
  localparam int unsigned COUNT_FRAME_ERRORS = 3;
  localparam int unsigned COUNT_TIMEOUTS = 4;
  localparam int unsigned OSD_K = (K_MAX < 6) ? K_MAX : 6;

  class tb_tests_gaps;

    static int unsigned tag = 0;

    // sliding bank with OSD

    // Zero priors keep every posterior at zero, so a window with a nonzero syndrome reaches the cap,
    // every key is 0 and the candidates are columns 0 to K' - 1. A syndrome of candidate columns is
    // solved at cost 0 with confidence 127 and correction 0 (no logicals loaded). Every candidate
    // lies in a committed block-column, so the patched carry of a solved middle window is zero.
    static function tb_sliding_code osd_sliding_code(input int unsigned commit_rounds);
      tb_sliding_code code;
      code = sliding_small_code(commit_rounds, 8);
      code.prior = 0;
      code.osd_enable = 1'b1;
      code.osd_accept = 1'b1;
      code.osd_k = OSD_K;
      code.osd_order = 4;
      return code;
    endfunction

    static task automatic start(input tb_sliding_code code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_slide::load(code);
      tb_lib::program_osd(code);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      tb_scoreboard_state::timeouts = 0;
    endtask

    static task automatic reload(input tb_sliding_code code);
      tb_slide::load(code);
      tb_lib::program_osd(code);
      tb_lib::commit(1'b0);
    endtask

    static function int unsigned window_spacing(input tb_sliding_code code);
      return code.window_cycles() + code.osd_cycles();
    endfunction

    // Columns 1 and 4 cancel on the two equal block-rows 0 and 1 and leave a word on block-row 2, so
    // a final window whose carried rows are zero can still be solved.
    static function void final_syndrome(input tb_sliding_code code, output logic [63:0] rows[8]);
      for (int row = 0; row < 8; row++) rows[row] = '0;
      tb_tests_osd::add_column(code, 1, rows);
      tb_tests_osd::add_column(code, 4, rows);
      for (int row = 0; row < int'((code.rounds - code.commit_rounds) * code.beats_per_round); row++) begin
        if (rows[row] != '0) tb_error($sformatf("stimulus: final syndrome has carried row %0d set", row));
      end
      if (rows[code.mb-1] == '0) tb_error("stimulus: final syndrome is zero");
    endfunction

    // Window 0 holds the syndrome of one candidate column and is solved. Later windows are zero
    // (decided at iteration zero) unless final_solved puts the word of final_syndrome on the new
    // rows of the final window, which is then solved too.
    static function tb_attempt osd_attempt(input tb_sliding_code code, input int unsigned middle_windows,
                                           input bit final_solved, input logic [15:0] outcome);
      tb_attempt attempt;
      logic [63:0] window[8];
      logic [63:0] last_rows[8];
      logic [63:0] detector[MAX_BEATS];
      logic [63:0] raw[MAX_BEATS];
      logic [63:0] active;
      int unsigned first_new;
      bit accept;

      attempt = tb_slide::new_attempt(code, tag, ATTEMPT_ZERO, middle_windows, outcome);
      tag = (tag + 1) & 8'hFF;
      active = lane_mask(code.z);
      for (int k = 0; k < MAX_BEATS; k++) detector[k] = '0;

      for (int row = 0; row < 8; row++) window[row] = '0;
      tb_tests_osd::add_column(code, rand_range(0, OSD_K - 1), window);
      for (int row = 0; row < int'(code.mb); row++) detector[row] = window[row];

      if (final_solved && middle_windows != 0) begin
        final_syndrome(code, last_rows);
        first_new = (code.rounds - code.commit_rounds) * code.beats_per_round;
        for (int row = first_new; row < int'(code.mb); row++)
          detector[middle_windows * code.new_beats() + row] = last_rows[row];
      end

      for (int k = 0; k < int'(attempt.beats); k++) begin
        raw[k] = detector[k];
        if (k >= int'(code.beats_per_round)) raw[k] ^= raw[k-code.beats_per_round];
        attempt.data[k] = (raw[k] & active) | (attempt.data[k] & ~active);
      end

      accept = code.osd_accept && ((outcome & code.check_mask[15:0]) == 0) && CONF_FULL >= code.osd_threshold;
      attempt.expected = with_osd(make_beat(attempt.tag, accept, 1'b0, STATUS_DECODED, code.iter_cap, CONF_FULL, 0,
                                            outcome), 1'b1);
      attempt.expected_mask = BEAT_ALL;
      return attempt;
    endfunction

    static function int unsigned solved_passes(input tb_attempt attempt, input bit final_solved);
      return (final_solved && attempt.windows > 1) ? 2 : 1;
    endfunction

    static function logic [63:0] timeout_beat(input tb_attempt attempt);
      return make_beat(attempt.tag, 1'b0, 1'b0, STATUS_TIMEOUT, 0, 0, 0, attempt.outcome);
    endfunction

    // one attempt, window-ending beats spaced by T(b) + O(b), decision stream open
    static task automatic single_attempt(input tb_sliding_code code, input tb_attempt attempt, output int unsigned latency,
                                         output bit timed_out);
      int unsigned count;
      decision_beat_t beat;
      bit ok;
      count = tb_scoreboard_state::received.size();
      tb_latency_state::clear();
      tb_expect::expect_either(attempt.expected, BEAT_ALL, timeout_beat(attempt), BEAT_ALL);
      tb_slide::send_spaced(attempt, 0, attempt.beats, window_spacing(code), ok);
      tb_lib::drain(5000);
      latency = 0;
      timed_out = 1'b0;
      if (tb_scoreboard_state::received.size() != count + 1 || tb_latency_state::measured != 1) begin
        tb_error($sformatf("single attempt: no single decision for tag %0d", attempt.tag));
        return;
      end
      beat = tb_scoreboard_state::received[count];
      timed_out = (beat.status == STATUS_TIMEOUT);
      latency = tb_latency_state::latency[0];
    endtask

    static task automatic check_status(input string label, input logic [31:0] expected, input logic [31:0] mask);
      logic [31:0] value;
      tb_lib::read_reg(REG_STATUS, value);
      if ((value & mask) !== (expected & mask))
        tb_error($sformatf("%s: STATUS %h, expected %h under mask %h", label, value, expected, mask));
    endtask

    // Every counter from a snapshot. The decision counters and both OSD histograms follow from the
    // decisions received since the last clear, the pass and window counters are given; a negative
    // overrun count is not checked.
    static task automatic check_counters(input string label, input int unsigned runs, input int unsigned solved,
                                         input int unsigned windows, input int overruns, input int unsigned check_mask);
      decision_beat_t beat;
      int unsigned expected[STAT_COUNTERS];
      int unsigned accepts;
      int unsigned conf_bins[HIST_BINS];
      int unsigned cost_count;
      logic [31:0] value;

      for (int index = 0; index < STAT_COUNTERS; index++) expected[index] = 0;
      for (int index = 0; index < HIST_BINS; index++) conf_bins[index] = 0;
      accepts = 0;
      cost_count = 0;
      foreach (tb_scoreboard_state::received[index]) begin
        beat = tb_scoreboard_state::received[index];
        expected[COUNT_DECISIONS]++;
        if (beat.accept) expected[COUNT_ACCEPTS]++;
        if (beat.converged) expected[COUNT_CONVERGED]++;
        if (beat.status == STATUS_FRAME_ERROR) expected[COUNT_FRAME_ERRORS]++;
        if (beat.status == STATUS_TIMEOUT) expected[COUNT_TIMEOUTS]++;
        if (beat.accept && !beat.converged) accepts++;
        if (beat.status == STATUS_DECODED && beat.osd && (beat.corrected & check_mask[15:0]) == 0) begin
          conf_bins[beat.confidence>>3]++;
          cost_count++;
        end
      end

      tb_lib::cycles(4);
      tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
      for (int index = 0; index < STAT_COUNTERS - 1; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_STAT_BASE + 4 * index), value);
        if (value !== expected[index])
          tb_error($sformatf("%s: statistics counter %0d is %0d, expected %0d", label, index, value, expected[index]));
      end
      tb_lib::read_reg(REG_STAT_OSD_RUNS, value);
      if (value !== runs) tb_error($sformatf("%s: STAT_OSD_RUNS %0d, expected %0d", label, value, runs));
      tb_lib::read_reg(REG_STAT_OSD_SOLVED, value);
      if (value !== solved) tb_error($sformatf("%s: STAT_OSD_SOLVED %0d, expected %0d", label, value, solved));
      tb_lib::read_reg(REG_STAT_OSD_ACCEPTS, value);
      if (value !== accepts) tb_error($sformatf("%s: STAT_OSD_ACCEPTS %0d, expected %0d", label, value, accepts));
      tb_lib::read_reg(REG_STAT_WINDOWS, value);
      if (value !== windows) tb_error($sformatf("%s: STAT_WINDOWS %0d, expected %0d", label, value, windows));
      if (overruns >= 0) begin
        tb_lib::read_reg(REG_STAT_OVERRUNS, value);
        if (value !== overruns) tb_error($sformatf("%s: STAT_OVERRUNS %0d, expected %0d", label, value, overruns));
      end
      for (int index = 0; index < HIST_BINS; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_OSD_CONF_HIST_BASE + 4 * index), value);
        if (value !== conf_bins[index])
          tb_error($sformatf("%s: OSD_CONF_HIST_%0d is %0d, expected %0d", label, index, value, conf_bins[index]));
        tb_lib::read_reg(APB_ADDR_W'(REG_OSD_COST_HIST_BASE + 4 * index), value);
        if (value !== ((index == 0) ? cost_count : 0))
          tb_error($sformatf("%s: OSD_COST_HIST_%0d is %0d, expected %0d", label, index, value,
                             (index == 0) ? cost_count : 0));
      end
    endtask

    // flush while a middle window is in OSD

    static task automatic test_sliding_flush();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt good;
      int unsigned latency;
      int unsigned runs;
      int unsigned windows;
      int unsigned received;
      int unsigned taken;
      longint unsigned closed;
      string label;
      bit timed_out;
      bit ok;

      runs = 0;
      windows = 0;
      for (int commit_rounds = 1; commit_rounds <= 2; commit_rounds++) begin
        code = osd_sliding_code(commit_rounds);
        if (commit_rounds == 1) start(code);
        else reload(code);

        // window 0 alone, for the time of its OSD pass
        attempt = osd_attempt(code, 0, 1'b0, 16'(rand32()));
        single_attempt(code, attempt, latency, timed_out);
        if (timed_out) tb_error("osd sliding flush: reference attempt timed out");
        runs++;
        windows++;

        for (int step = -8; step <= 8; step += 4) begin
          // the flush lands in the OSD pass of window 0, with C = 2 after the first new beat of window 1
          attempt = osd_attempt(code, 2, 1'b1, 16'(rand32()));
          taken = code.mb + commit_rounds - 1;
          label = $sformatf("osd sliding flush, C %0d, tag %0d, flush %0d cycles from the middle of OSD, %0d beats taken",
                            commit_rounds, attempt.tag, step, taken);
          tb_expect::expect_beat(attempt.frame_error_beat(16'h0), BEAT_ALL);
          tb_slide::send(attempt, 0, code.mb, 0, ok);
          closed = tb_clock::cycle;
          tb_slide::send(attempt, code.mb, taken - code.mb, 0, ok);
          while (tb_clock::cycle < closed + tb_tests_osd::inside_osd(code, latency, step) - 3) @(tb_clock::tick);
          check_status({label, ", before the flush"}, 32'h18, 32'h18);
          tb_lib::write_reg(REG_CMD, CMD_FLUSH);
          check_status({label, ", after the flush"}, 32'h0, 32'h8);
          tb_lib::drain(5000);
          runs++;
          windows++;

          // its later beats are dropped up to TLAST, then an attempt with both windows solved
          tb_slide::send(attempt, taken, attempt.beats - taken, 0, ok);
          tb_lib::cycles(20);
          check_status({label, ", after its later beats"}, 32'h0, 32'h8);
          tb_lib::check_reg(REG_IRQ_STATUS, 32'h4, 32'h4);
          tb_lib::write_reg(REG_IRQ_STATUS, 32'h4);

          // window 0 of the next attempt would otherwise wait for the flushed attempt's middle window
          tb_lib::cycles(window_spacing(code));
          good = osd_attempt(code, 1, 1'b1, 16'(rand32()));
          tb_slide::expect_attempt(good);
          tb_slide::send_spaced(good, 0, good.beats, window_spacing(code), ok);
          tb_lib::drain(5000);
          runs += 2;
          windows += 2;
          if (error_count != 0) return;
        end
      end

      received = tb_scoreboard_state::received.size();
      if (received != 22) tb_error($sformatf("osd sliding flush: %0d decisions, expected 22", received));
      check_counters("osd sliding flush", runs, runs, windows, 0, code.check_mask);
    endtask

    // reset while a middle window is in OSD

    static task automatic test_sliding_reset();
      tb_sliding_code code;
      tb_attempt attempt;
      tb_attempt good;
      int unsigned latency;
      int unsigned taken;
      longint unsigned closed;
      string label;
      bit timed_out;
      bit ok;

      for (int round = 0; round < 6; round++) begin
        code = osd_sliding_code(1 + round % 2);
        start(code);
        attempt = osd_attempt(code, 0, 1'b0, 16'(rand32()));
        single_attempt(code, attempt, latency, timed_out);

        attempt = osd_attempt(code, 2, 1'b1, 16'(rand32()));
        taken = code.mb + code.commit_rounds - 1;
        label = $sformatf("osd sliding reset %0d, C %0d, tag %0d", round, code.commit_rounds, attempt.tag);
        tb_slide::send(attempt, 0, code.mb, 0, ok);
        closed = tb_clock::cycle;
        tb_slide::send(attempt, code.mb, taken - code.mb, 0, ok);
        while (tb_clock::cycle < closed + tb_tests_osd::inside_osd(code, latency, 4 * (round / 2) - 4)) @(tb_clock::tick);
        tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        tb_scoreboard_state::clear_received();

        // no decision from the cut attempt, its later beats dropped, counters from zero
        start(code);
        tb_slide::send(attempt, taken, attempt.beats - taken, 0, ok);
        tb_lib::cycles(20);
        check_status({label, ", after its later beats"}, 32'h1, 32'h19);
        if (tb_scoreboard_state::received.size() != 0)
          tb_error($sformatf("%s: %0d decisions from the cut attempt", label, tb_scoreboard_state::received.size()));
        good = osd_attempt(code, 1, 1'b1, 16'(rand32()));
        tb_slide::expect_attempt(good);
        tb_slide::send_spaced(good, 0, good.beats, window_spacing(code), ok);
        tb_lib::drain(5000);
        check_counters(label, 2, 2, 2, 0, code.check_mask);
        if (error_count != 0) return;
      end
    endtask

    // deadline expiry of a final window in OSD behind a middle window solved by OSD

    static task automatic test_sliding_expiry();
      tb_sliding_code code;
      tb_attempt attempt;
      int unsigned reference;
      int unsigned low;
      int unsigned runs;
      int unsigned windows;
      int unsigned overruns;
      int unsigned latency[int unsigned];
      int first_normal;
      bit outcome[int unsigned];
      bit timed_out;
      bit ok;

      code = osd_sliding_code(1);
      code.deadline = DEADLINE_MAX;
      start(code);
      attempt = osd_attempt(code, 1, 1'b1, 16'(rand32()));
      single_attempt(code, attempt, reference, timed_out);
      if (timed_out) tb_error("osd sliding expiry: timeout at the largest deadline");
      if (reference > code.job_cycles() + code.osd_cycles())
        tb_error($sformatf("osd sliding expiry: decided %0d cycles after the last beat, above J(b) + O(b) = %0d",
                           reference, code.job_cycles() + code.osd_cycles()));
      runs = 2;
      windows = 2;

      // every deadline from before the final window's OSD pass to its result
      low = (reference > code.osd_cycles() + 24) ? reference - code.osd_cycles() - 24 : 0;
      for (int unsigned deadline = low; deadline <= reference; deadline++) begin
        tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
        tb_lib::commit(1'b0);
        attempt = osd_attempt(code, 1, 1'b1, 16'(rand32()));
        single_attempt(code, attempt, latency[deadline], outcome[deadline]);
        runs += outcome[deadline] ? 1 : 2;
        windows += outcome[deadline] ? 1 : 2;
        if (error_count != 0) return;
      end

      first_normal = -1;
      for (int unsigned deadline = low; deadline <= reference; deadline++) begin
        if (!outcome[deadline] && first_normal < 0) first_normal = deadline;
        if (first_normal >= 0 && outcome[deadline])
          tb_error($sformatf("osd sliding expiry: timeout at deadline %0d after a normal result at %0d", deadline,
                             first_normal));
      end
      if (first_normal <= int'(low)) begin
        tb_error($sformatf("osd sliding expiry: no timeout below the first normal deadline %0d (swept from %0d)",
                           first_normal, low));
        return;
      end
      if (int'(low) > first_normal - int'(code.osd_cycles()) - 1)
        tb_error($sformatf("osd sliding expiry: the sweep from deadline %0d misses the start of OSD", low));
      for (int unsigned deadline = low; deadline <= reference; deadline++) begin
        if (!outcome[deadline] && latency[deadline] != reference)
          tb_error($sformatf("osd sliding expiry: normal result after %0d cycles at deadline %0d, %0d at the largest",
                             latency[deadline], deadline, reference));
        if (outcome[deadline] && latency[deadline] > reference - first_normal + deadline + 8)
          tb_error($sformatf("osd sliding expiry: timeout at deadline %0d decided %0d cycles after the last beat, limit %0d",
                             deadline, latency[deadline], reference - first_normal + deadline + 8));
      end
      tb_info($sformatf("osd sliding expiry: latency %0d, first normal result at deadline %0d, O(b) %0d, T(b) + O(b) %0d",
                        reference, first_normal, code.osd_cycles(), window_spacing(code)));

      // the final beat right behind window 0 waits for its OSD pass and carry (an overrun), and a
      // deadline far below J(b) ends the final window before it can be decoded
      overruns = 0;
      for (int deadline = 0; deadline < 3; deadline++) begin
        tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
        tb_lib::commit(1'b0);
        attempt = osd_attempt(code, 1, 1'b1, 16'(rand32()));
        tb_expect::expect_beat(timeout_beat(attempt), BEAT_ALL);
        tb_slide::send(attempt, 0, attempt.beats, 0, ok);
        tb_lib::drain(5000);
        runs++;
        windows++;
        overruns++;
      end
      tb_lib::check_reg(REG_IRQ_STATUS, IRQ_TIMEOUT | IRQ_OVERRUN, IRQ_TIMEOUT | IRQ_OVERRUN);
      check_counters("osd sliding expiry", runs, runs, windows, overruns, code.check_mask);
    endtask

    // decision stream stalled while sliding attempts with OSD windows arrive

    static task automatic test_sliding_backpressure();
      tb_sliding_code code;
      tb_attempt attempt;
      int unsigned runs;
      int unsigned windows;
      int unsigned stalls;
      int unsigned sent;
      bit final_solved;
      bit ok;

      code = osd_sliding_code(1);
      start(code);
      tb_sequencer_state::mode = READY_STALLED;
      tb_aggregator_state::clear_stats();
      runs = 0;
      windows = 0;
      sent = 0;
      fork
        begin
          for (int index = 0; index < 12; index++) begin
            final_solved = (index % 2 == 1);
            attempt = osd_attempt(code, index % 3, final_solved, 16'(rand32()));
            tb_slide::expect_attempt(attempt);
            tb_slide::send(attempt, 0, attempt.beats, 0, ok);
            runs += solved_passes(attempt, final_solved);
            windows += attempt.windows;
            sent++;
          end
        end
        begin
          tb_lib::cycles(2500);
          if (tb_scoreboard_state::received.size() != 0)
            tb_error("osd sliding backpressure: a decision left while TREADY was low");
          stalls = tb_aggregator_state::stall_cycles;
          if (stalls < 1500)
            tb_error($sformatf("osd sliding backpressure: aggregator stalled for only %0d cycles", stalls));
          tb_info($sformatf("osd sliding backpressure: aggregator stalled %0d cycles, %0d attempts sent", stalls, sent));
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);

      tb_sequencer_state::mode = READY_RANDOM;
      tb_sequencer_state::ready_percent = 20;
      for (int index = 0; index < 10; index++) begin
        final_solved = (index % 3 != 0);
        attempt = osd_attempt(code, 1 + index % 2, final_solved, 16'(rand32()));
        tb_slide::expect_attempt(attempt);
        tb_slide::send(attempt, 0, attempt.beats, 0, ok);
        runs += solved_passes(attempt, final_solved);
        windows += attempt.windows;
      end
      tb_lib::drain(20000);
      tb_sequencer_state::mode = READY_ALWAYS;
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("osd sliding backpressure: %0d attempts timed out", tb_scoreboard_state::timeouts));
      check_counters("osd sliding backpressure", runs, runs, windows, -1, code.check_mask);
    endtask

    // K above the active column count

    // Two equal block-rows on two block-columns of Z 2, so four active columns. Every check has two
    // columns, because a check of one column would let zero priors converge.
    static function tb_code narrow_code(input int unsigned k);
      tb_code code;
      code = tb_tests_osd::small_osd_code(k);
      code.nb = 2;
      code.z = 2;
      code.clear_slots();
      for (int row = 0; row < 2; row++) begin
        for (int slot = 0; slot < 2; slot++) begin
          code.slot_valid[row][slot] = 1'b1;
          code.slot_col[row][slot] = slot;
          code.slot_shift[row][slot] = 1 - slot;
        end
      end
      return code;
    endfunction

    static task automatic test_k_columns();
      tb_code code;
      tb_job job;
      int unsigned ks[3];
      int unsigned latency[3];
      int unsigned measured;
      int unsigned runs;
      int expected_difference;
      bit timed_out;
      bit ok;

      ks = '{OSD_K, 4, 1};
      runs = 0;
      foreach (ks[index]) begin
        code = narrow_code(ks[index]);
        if (index == 0) tb_tests_osd::start(code);
        else tb_tests_osd::reload(code);

        // a solved job for the time, then every candidate alone, two columns and an unsolvable job
        tb_tests_osd::single_run(tb_tests_osd::solved_job(code, 0), latency[index], timed_out);
        if (timed_out) tb_error($sformatf("osd K above the columns, K %0d: timeout", code.osd_k));
        runs++;
        for (int column = 0; column < int'(tb_tests_osd::candidates(code)); column++) begin
          job = tb_tests_osd::solved_job(code, column);
          tb_tests_osd::single_run(job, measured, timed_out);
          if (measured != latency[index])
            tb_error($sformatf("osd K above the columns, K %0d: column %0d decided after %0d cycles, %0d before",
                               code.osd_k, column, measured, latency[index]));
          runs++;
        end
        begin
          int unsigned columns[$];
          columns = '{0, 2};
          job = tb_tests_osd::error_job(code, columns, 16'(rand32()));
          tb_lib::expect_job(job);
          tb_lib::send_job(job, 0, ok);
        end
        job = tb_tests_osd::failed_job(code);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(5000);
        runs += 2;
        tb_info($sformatf("osd K above the columns: K %0d of %0d active columns, latency %0d, O(b) %0d", code.osd_k,
                          code.nb * code.z, latency[index], code.osd_cycles()));
      end

      // the pass takes the time of the programmed K, not of K'
      for (int index = 1; index < 3; index++) begin
        expected_difference = int'(ks[0]) - int'(ks[index])
                            + 2 * (int'((ks[0] + OSD_GROUP - 1) / OSD_GROUP) - int'((ks[index] + OSD_GROUP - 1) / OSD_GROUP));
        if (int'(latency[0]) - int'(latency[index]) != expected_difference)
          tb_error($sformatf("osd K above the columns: K %0d and K %0d decided %0d cycles apart, expected %0d", ks[0],
                             ks[index], int'(latency[0]) - int'(latency[index]), expected_difference));
      end
      tb_tests_osd::check_counters("osd K above the columns", runs, code.check_mask);
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "gaps_osd_sliding_flush": test_sliding_flush();
        "gaps_osd_sliding_reset": test_sliding_reset();
        "gaps_osd_sliding_expiry": test_sliding_expiry();
        "gaps_osd_sliding_backpressure": test_sliding_backpressure();
        "gaps_osd_k_columns": test_k_columns();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
