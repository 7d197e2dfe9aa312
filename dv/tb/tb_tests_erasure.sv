package tb_tests_erasure_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_sliding_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_ports_pkg::tb_tests_ports;
  import tb_tests_osd_pkg::tb_tests_osd;

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] CMD_FLUSH = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;
  localparam logic [31:0] IRQ_ALL = 32'h3F;
  localparam logic [31:0] IRQ_FRAME = 32'h4;
  localparam logic [31:0] ERASURE_RESET = 32'hFFFF_0000;
  localparam logic [31:0] ERASURE_FIELDS = (32'((1 << FB_W) - 1)) | 32'h0000_7F00 | 32'hFFFF_0000;
  localparam logic [31:0] SOURCE_FIELDS = 32'h1 | (32'((1 << FLAG_W) - 1) << 8);
  localparam int unsigned LATENCY_LIMIT = 448;
  localparam int unsigned JOB_PERIOD = 512;
  localparam int unsigned ROUND_PERIOD = 64;
  localparam int unsigned COUNT_DECISIONS = 0;
  localparam int unsigned COUNT_ACCEPTS = 1;
  localparam int unsigned COUNT_CONVERGED = 2;
  localparam int unsigned COUNT_FRAME_ERRORS = 3;
  localparam int unsigned COUNT_TIMEOUTS = 4;

  typedef enum int {
    FRAME_ZERO,
    FRAME_STUCK,
    FRAME_SOLVED
  } frame_kind_e;

  typedef enum int {
    FLAGS_NONE,
    FLAGS_ONE,
    FLAGS_RANDOM
  } flag_fill_e;

  class tb_tests_erasure;

    static int unsigned tag = 0;

    // erased-column count and limit of every job sent, by tag, for the statistics
    static int unsigned count_of[int];
    static int unsigned limit_of[int];

    static function bit full_size_build();
      return MB_MAX >= 8 && NB_MAX >= 24 && Z_MAX >= 64 && SLOTS >= 12 && K_MAX >= 32;
    endfunction

    // codes

    // block-column c reads flag word c mod ROUNDS x FB, every source of a column below NB enabled
    static function void spread_sources(input tb_code code);
      int unsigned words;
      words = code.rounds * code.flag_beats;
      code.clear_sources();
      for (int column = 0; column < int'(code.nb); column++) begin
        code.source_enable[column] = 1'b1;
        code.source_word[column] = (words == 0) ? 0 : column % words;
      end
    endfunction

    static function tb_code flag_code(input tb_code base, input int unsigned flag_beats, input int unsigned prior);
      tb_code code;
      code = base;
      code.flag_beats = flag_beats;
      code.erasure_prior = prior;
      spread_sources(code);
      return code;
    endfunction

    static function tb_code small_flag_code(input int unsigned flag_beats);
      tb_code code;
      code = small_code(2);
      code.iter_cap = 8;
      return flag_code(code, flag_beats, 0);
    endfunction

    // all priors 0, so OSD ranks columns in index order with or without erasures
    static function tb_code small_osd_flag_code(input int unsigned flag_beats);
      tb_code code;
      code = tb_tests_osd::small_osd_code(6);
      return flag_code(code, flag_beats, 0);
    endfunction

    // stimulus

    static function void make_flags(input tb_code code, input flag_fill_e fill, output logic [63:0] flags[$]);
      flags.delete();
      for (int word = 0; word < int'(code.rounds * code.flag_beats); word++) begin
        case (fill)
          FLAGS_RANDOM: flags.push_back(rand64() & rand64() & rand64() & lane_mask(code.z));
          default: flags.push_back(64'h0);
        endcase
      end
      if (fill != FLAGS_NONE && flags.size() != 0) flags[code.source_word[0]][0] = 1'b1;
    endfunction

    static function int unsigned erased_count(input tb_code code, input logic [63:0] flags[$]);
      int unsigned count;
      count = 0;
      if (code.flag_beats == 0) return 0;
      for (int column = 0; column < int'(code.nb); column++) begin
        if (code.source_enable[column] && code.source_word[column] < flags.size())
          count += $countones(flags[code.source_word[column]] & lane_mask(code.z));
      end
      return (count > ERASED_MAX) ? ERASED_MAX : count;
    endfunction

    static function void limit_decision(inout logic [63:0] data, input int unsigned count, input int unsigned limit);
      decision_beat_t beat;
      beat = data;
      if (count > limit) beat.accept = 1'b0;
      beat.erased = (count != 0);
      data = beat;
    endfunction

    // block-rows 0 and 1 are equal, so a difference there is never met
    static function void make_detector(input tb_code code, input frame_kind_e kind, input int unsigned column,
                                       output logic [63:0] detector[8]);
      logic [63:0] active;
      active = lane_mask(code.z);
      for (int k = 0; k < 8; k++) detector[k] = '0;
      case (kind)
        FRAME_STUCK: begin
          detector[0] = (rand64() & active) | 64'd1;
          detector[1] = detector[0] ^ (64'd1 << rand_range(0, code.z - 1));
          for (int k = 2; k < int'(code.mb); k++) detector[k] = rand64() & active;
        end
        FRAME_SOLVED: tb_tests_osd::add_column(code, column, detector);
        default: ;
      endcase
    endfunction

    // a job of ROUNDS rounds, each BPR detector beats and FB flag beats
    static function tb_job assemble(input tb_code code, input frame_kind_e kind, input logic [63:0] detector[8],
                                    input logic [63:0] flags[$], input logic [15:0] outcome);
      tb_job job;
      logic [63:0] raw[8];
      logic [63:0] active;
      int unsigned beat;
      int unsigned row;
      int unsigned count;
      bit accept;

      job = new();
      job.tag = tag & 8'hFF;
      tag++;
      job.kind = (kind == FRAME_ZERO) ? JOB_ZERO : JOB_STUCK;
      job.outcome = outcome;
      job.beats = code.beats();
      active = lane_mask(code.z);
      for (int k = 0; k < 8; k++) raw[k] = '0;

      beat = 0;
      for (int round = 0; round < int'(code.rounds); round++) begin
        for (int position = 0; position < int'(code.round_beats()); position++) begin
          if (position < int'(code.beats_per_round)) begin
            row = round * code.beats_per_round + position;
            raw[row] = detector[row];
            if (round > 0) raw[row] ^= raw[row-code.beats_per_round];
            job.data[beat] = (raw[row] & active) | (rand64() & ~active);
          end else begin
            job.data[beat] = flags[round*code.flag_beats+position-code.beats_per_round] | (rand64() & ~active);
          end
          job.user[beat] = {16'(rand32()), 3'(round), 8'(job.tag)};
          job.last[beat] = (beat == job.beats - 1);
          beat++;
        end
      end
      job.user[job.beats-1][TUSER_W-1:TAG_W+ROUND_W] = outcome;

      count = erased_count(code, flags);
      count_of[job.tag] = count;
      limit_of[job.tag] = code.erasure_limit;
      case (kind)
        FRAME_ZERO: begin
          accept = ((outcome & code.check_mask[15:0]) == 0) && (CONF_FULL >= code.threshold);
          job.expected = make_beat(job.tag, accept, 1'b1, STATUS_DECODED, (count != 0) ? 1 : 0, CONF_FULL, 0, outcome);
        end
        FRAME_SOLVED: job.expected = tb_tests_osd::osd_beat(code, job.tag, outcome, 1'b1);
        default: job.expected = make_beat(job.tag, 1'b0, 1'b0, STATUS_DECODED, code.iter_cap, CONF_FULL, 0, outcome);
      endcase
      limit_decision(job.expected, count, code.erasure_limit);
      job.expected_mask = BEAT_ALL;
      return job;
    endfunction

    static function tb_job flag_job(input tb_code code, input frame_kind_e kind, input int unsigned column,
                                    input logic [63:0] flags[$], input logic [15:0] outcome);
      logic [63:0] detector[8];
      make_detector(code, kind, column, detector);
      return assemble(code, kind, detector, flags, outcome);
    endfunction

    static function bit erased_bit(input logic [63:0] data);
      decision_beat_t beat;
      beat = data;
      return beat.erased;
    endfunction

    static function tb_job new_job(input tb_code code, input frame_kind_e kind, input flag_fill_e fill);
      logic [63:0] flags[$];
      make_flags(code, fill, flags);
      return flag_job(code, kind, (kind == FRAME_SOLVED) ? rand_range(0, tb_tests_osd::candidates(code) - 1) : 0,
                      flags, 16'(rand32()) & ~16'(code.check_mask));
    endfunction

    // sliding attempt of W + k C rounds with FB flag beats after every round; returns the count
    static function tb_attempt flag_attempt(input tb_sliding_code code, input int unsigned middle_windows,
                                            output int unsigned count);
      tb_attempt attempt;
      logic [63:0] detector[MAX_BEATS];
      logic [63:0] raw[MAX_BEATS];
      logic [63:0] flags[$];
      logic [63:0] active;
      logic [31:0] columns;
      int unsigned rounds;
      int unsigned new_rows;
      int unsigned row;
      int unsigned beat;
      int unsigned first_word;

      attempt = new();
      attempt.tag = tag & 8'hFF;
      tag++;
      attempt.kind = ATTEMPT_STUCK;
      attempt.windows = middle_windows + 1;
      attempt.outcome = 16'(rand32());
      attempt.mb = code.rounds * code.round_beats();
      attempt.new_beats = code.commit_rounds * code.round_beats();
      attempt.beats_per_round = code.round_beats();
      rounds = code.rounds + middle_windows * code.commit_rounds;
      attempt.beats = rounds * code.round_beats();
      new_rows = code.commit_rounds * code.beats_per_round;
      active = lane_mask(code.z);
      if (attempt.beats > MAX_BEATS) begin
        tb_error($sformatf("attempt: %0d beats, at most %0d", attempt.beats, MAX_BEATS));
        count = 0;
        return attempt;
      end

      for (int k = 0; k < MAX_BEATS; k++) begin
        detector[k] = (k < int'(rounds * code.beats_per_round)) ? (rand64() & active) : '0;
        raw[k] = '0;
      end
      for (int window = 0; window < int'(attempt.windows); window++) begin
        row = window * new_rows + code.stuck_row;
        detector[row] |= 64'd1;
        detector[row+1] = detector[row] ^ (64'd1 << rand_range(0, code.z - 1));
      end
      for (int word = 0; word < int'(rounds * code.flag_beats); word++)
        flags.push_back((rand_range(0, 7) == 0) ? (64'd1 << rand_range(0, code.z - 1)) : 64'h0);

      beat = 0;
      for (int round = 0; round < int'(rounds); round++) begin
        for (int position = 0; position < int'(code.round_beats()); position++) begin
          if (position < int'(code.beats_per_round)) begin
            row = round * code.beats_per_round + position;
            raw[row] = detector[row];
            if (round > 0) raw[row] ^= raw[row-code.beats_per_round];
            attempt.data[beat] = (raw[row] & active) | (rand64() & ~active);
          end else begin
            attempt.data[beat] = flags[round*code.flag_beats+position-code.beats_per_round] | (rand64() & ~active);
          end
          attempt.user[beat] = {16'(rand32()), 3'(round_index(round)), 8'(attempt.tag)};
          attempt.last[beat] = (beat == attempt.beats - 1);
          beat++;
        end
      end
      attempt.user[attempt.beats-1][TUSER_W-1:TAG_W+ROUND_W] = attempt.outcome;

      // middle windows count their committed block-columns, the final window every block-column
      count = 0;
      for (int window = 0; window < int'(attempt.windows); window++) begin
        columns = (window < int'(middle_windows)) ? code.commit_mask : '1;
        first_word = window * code.commit_rounds * code.flag_beats;
        for (int column = 0; column < int'(code.nb); column++) begin
          if (code.source_enable[column] && columns[column])
            count += $countones(flags[first_word+code.source_word[column]] & active);
        end
      end
      if (count > ERASED_MAX) count = ERASED_MAX;
      count_of[attempt.tag] = count;
      limit_of[attempt.tag] = code.erasure_limit;

      attempt.expected = make_beat(attempt.tag, 1'b0, 1'b0, STATUS_DECODED, code.iter_cap, 0, 0, 0);
      limit_decision(attempt.expected, count, code.erasure_limit);
      attempt.expected_mask = with_erased(with_osd(decision_mask(1'b1), 1'b1), 1'b1);
      return attempt;
    endfunction

    // configuration

    static task automatic load(input tb_code code);
      tb_lib::program_code(code);
      tb_lib::program_osd(code);
      tb_lib::program_erasure(code);
    endtask

    static task automatic reload(input tb_code code);
      load(code);
      tb_lib::commit(1'b0);
    endtask

    static task automatic start(input tb_code code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_tests_osd::fill_support(code, 1'b0);
      load(code);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      tb_scoreboard_state::timeouts = 0;
    endtask

    static task automatic wait_until(input longint unsigned cycle);
      while (tb_clock::cycle < cycle) @(tb_clock::tick);
    endtask

    // statistics

    static function bit limit_rejected(input decision_beat_t beat);
      if (beat.status != STATUS_DECODED || !count_of.exists(beat.tag)) return 1'b0;
      return count_of[beat.tag] > limit_of[beat.tag];
    endfunction

    static task automatic compare(input string label, input string name, input logic [31:0] value,
                                  input int unsigned expected);
      if (value !== expected) tb_error($sformatf("%s: %s is %0d, expected %0d", label, name, value, expected));
    endtask

    // every counter and histogram from one snapshot, predicted from the decisions received since
    // the last clear; OSD runs come from the caller
    static task automatic check_counters(input string label, input int unsigned osd_runs, input int unsigned check_mask);
      decision_beat_t beat;
      int unsigned counters[STAT_COUNTERS];
      int unsigned conf_bins[HIST_BINS];
      int unsigned osd_conf_bins[HIST_BINS];
      int unsigned erased_bins[ERASED_HIST_BINS];
      int unsigned osd_solved;
      int unsigned osd_accepts;
      int unsigned osd_histogram;
      int unsigned erased;
      int unsigned erased_accepts;
      int unsigned limit_rejects;
      int unsigned cost_total;
      int unsigned count;
      bit clean;
      logic [31:0] value;

      for (int index = 0; index < STAT_COUNTERS; index++) counters[index] = 0;
      for (int index = 0; index < HIST_BINS; index++) begin
        conf_bins[index] = 0;
        osd_conf_bins[index] = 0;
      end
      for (int index = 0; index < ERASED_HIST_BINS; index++) erased_bins[index] = 0;
      osd_solved = 0;
      osd_accepts = 0;
      osd_histogram = 0;
      erased = 0;
      erased_accepts = 0;
      limit_rejects = 0;

      foreach (tb_scoreboard_state::received[index]) begin
        beat = tb_scoreboard_state::received[index];
        clean = (beat.corrected & check_mask[15:0]) == 0;
        count = (beat.status == STATUS_DECODED && count_of.exists(beat.tag)) ? count_of[beat.tag] : 0;
        counters[COUNT_DECISIONS]++;
        if (beat.accept) counters[COUNT_ACCEPTS]++;
        if (beat.converged) counters[COUNT_CONVERGED]++;
        if (beat.status == STATUS_FRAME_ERROR) counters[COUNT_FRAME_ERRORS]++;
        if (beat.status == STATUS_TIMEOUT) counters[COUNT_TIMEOUTS]++;
        if (beat.accept && !beat.converged) osd_accepts++;
        if (beat.erased) erased++;
        if (beat.erased && beat.accept) erased_accepts++;
        if (limit_rejected(beat)) limit_rejects++;
        if (beat.status == STATUS_DECODED && clean) erased_bins[(count > 15) ? 15 : count]++;
        if (beat.status == STATUS_DECODED && beat.converged && clean && !limit_rejected(beat))
          conf_bins[beat.confidence>>3]++;
        if (beat.status == STATUS_DECODED && beat.osd) begin
          osd_solved++;
          if (clean && !limit_rejected(beat)) begin
            osd_conf_bins[beat.confidence>>3]++;
            osd_histogram++;
          end
        end
      end

      tb_lib::cycles(4);
      tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
      for (int index = 0; index < STAT_COUNTERS - 1; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_STAT_BASE + 4 * index), value);
        compare(label, $sformatf("statistics counter %0d", index), value, counters[index]);
      end
      for (int index = 0; index < HIST_BINS; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_HIST_BASE + 4 * index), value);
        compare(label, $sformatf("HIST_%0d", index), value, conf_bins[index]);
      end
      tb_lib::read_reg(REG_STAT_OSD_RUNS, value);
      compare(label, "STAT_OSD_RUNS", value, osd_runs);
      tb_lib::read_reg(REG_STAT_OSD_SOLVED, value);
      compare(label, "STAT_OSD_SOLVED", value, osd_solved);
      tb_lib::read_reg(REG_STAT_OSD_ACCEPTS, value);
      compare(label, "STAT_OSD_ACCEPTS", value, osd_accepts);
      cost_total = 0;
      for (int index = 0; index < HIST_BINS; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_OSD_CONF_HIST_BASE + 4 * index), value);
        compare(label, $sformatf("OSD_CONF_HIST_%0d", index), value, osd_conf_bins[index]);
        tb_lib::read_reg(APB_ADDR_W'(REG_OSD_COST_HIST_BASE + 4 * index), value);
        cost_total += value;
      end
      compare(label, "OSD cost histogram total", cost_total, osd_histogram);
      tb_lib::read_reg(REG_STAT_ERASED, value);
      compare(label, "STAT_ERASED", value, erased);
      tb_lib::read_reg(REG_STAT_ERASED_ACCEPTS, value);
      compare(label, "STAT_ERASED_ACCEPTS", value, erased_accepts);
      tb_lib::read_reg(REG_STAT_LIMIT_REJECTS, value);
      compare(label, "STAT_LIMIT_REJECTS", value, limit_rejects);
      for (int index = 0; index < ERASED_HIST_BINS; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_ERASED_HIST_BASE + 4 * index), value);
        compare(label, $sformatf("ERASED_HIST_%0d", index), value, erased_bins[index]);
      end
    endtask

    static function int unsigned osd_runs_of(input tb_code code);
      decision_beat_t beat;
      int unsigned runs;
      runs = 0;
      if (!code.osd_enable) return 0;
      foreach (tb_scoreboard_state::received[index]) begin
        beat = tb_scoreboard_state::received[index];
        if (beat.status == STATUS_DECODED && !beat.converged) runs++;
      end
      return runs;
    endfunction

    // latency

    static task automatic check_latency(input string label, input int unsigned count, input int unsigned bound,
                                        output int unsigned worst);
      worst = 0;
      if (tb_latency_state::measured != count)
        tb_error($sformatf("%s: %0d of %0d decisions measured", label, tb_latency_state::measured, count));
      foreach (tb_latency_state::latency[index]) begin
        if (tb_latency_state::latency[index] > LATENCY_LIMIT)
          tb_error($sformatf("%s: decision %0d after %0d cycles, limit %0d", label, index,
                             tb_latency_state::latency[index], LATENCY_LIMIT));
        if (tb_latency_state::latency[index] > bound)
          tb_error($sformatf("%s: decision %0d after %0d cycles, above the job bound %0d", label, index,
                             tb_latency_state::latency[index], bound));
        if (tb_latency_state::latency[index] > worst) worst = tb_latency_state::latency[index];
      end
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("%s: %0d timeouts", label, tb_scoreboard_state::timeouts));
    endtask

    // solved and failed erased jobs in turn, one every 512 cycles
    static task automatic periodic_jobs(input tb_code code, input int unsigned jobs, input string label);
      tb_job job;
      int unsigned worst;
      longint unsigned first;
      bit ok;

      start(code);
      tb_latency_state::clear();
      tb_throughput_state::clear();
      first = tb_aggregator_state::cycle;
      for (int index = 0; index < int'(jobs); index++) begin
        job = new_job(code, (index % 2 == 0) ? FRAME_SOLVED : FRAME_STUCK, FLAGS_RANDOM);
        if (!erased_bit(job.expected)) tb_error($sformatf("%s: job %0d has no erased column", label, index));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        while (tb_aggregator_state::cycle < first + (index + 1) * JOB_PERIOD) @(tb_clock::tick);
      end
      tb_lib::drain(5000);
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("%s: the aggregator stalled for %0d cycles", label, tb_throughput_state::stall_cycles));
      check_latency(label, jobs, code.osd_job_cycles(), worst);
      check_counters(label, osd_runs_of(code), code.check_mask);
      tb_info($sformatf("%s: worst %0d cycles over %0d jobs of %0d beats (limit %0d, J(b) %0d, O(b) %0d)", label, worst,
                        tb_latency_state::measured, code.beats(), LATENCY_LIMIT, code.job_cycles(),
                        code.osd_cycles()));
    endtask

    static task automatic test_latency();
      tb_code code;

      if (!full_size_build()) begin
        tb_error("erasure latency: needs the full-size build");
        return;
      end
      code = flag_code(tb_tests_osd::osd_code(full_code(8), 32, 4), 3, 0);
      periodic_jobs(code, 6, "erasure latency, BPR 1, FB 3");

      code = flag_code(tb_tests_osd::osd_code(full_code(1), 32, 4), 24, 0);
      periodic_jobs(code, 6, "erasure latency, BPR 8, FB 24");
    endtask

    // W 8, C 7, one round of one detector beat and three flag beats every 64 cycles
    static task automatic test_sliding_latency();
      tb_sliding_code code;
      tb_attempt attempts[$];
      int unsigned middle[$];
      int unsigned windows;
      int unsigned worst;
      int unsigned index;
      int unsigned count;
      longint unsigned first;
      bit ok;

      if (!full_size_build()) begin
        tb_error("erasure sliding latency: needs the full-size build");
        return;
      end
      code = sliding_full_code(7, 32);
      code.osd_enable = 1'b1;
      code.osd_k = 32;
      code.osd_order = 4;
      code.flag_beats = 3;
      spread_sources(code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_tests_osd::fill_support(code, 1'b0);
      tb_slide::load(code);
      tb_lib::program_osd(code);
      tb_lib::program_erasure(code);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      tb_scoreboard_state::timeouts = 0;
      tb_latency_state::clear();
      tb_throughput_state::clear();

      // block-rows 2 and 3 stay apart in every window, so OSD runs and fails in each
      middle = '{0, 2, 1, 3};
      windows = 0;
      foreach (middle[number]) begin
        attempts.push_back(flag_attempt(code, middle[number], count));
        tb_slide::expect_attempt(attempts[number]);
        windows += middle[number] + 1;
      end

      first = tb_aggregator_state::cycle + 2;
      index = 0;
      foreach (attempts[number]) begin
        for (int k = 0; k < int'(attempts[number].beats); k += code.round_beats()) begin
          while (tb_aggregator_state::cycle < first + index * ROUND_PERIOD) @(tb_clock::tick);
          for (int position = 0; position < int'(code.round_beats()); position++)
            tb_stream::send(attempts[number].data[k+position], attempts[number].user[k+position],
                            attempts[number].last[k+position], 0, ok);
          index++;
        end
      end
      tb_lib::drain(5000);

      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("erasure sliding latency: the aggregator stalled for %0d cycles",
                           tb_throughput_state::stall_cycles));
      check_latency("erasure sliding latency", attempts.size(), code.job_cycles() + code.osd_cycles(), worst);
      tb_lib::cycles(4);
      tb_slide::check_window_counters("erasure sliding latency", windows, 0);
      tb_lib::check_reg(REG_STAT_OSD_RUNS, 32'(windows), '1);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, IRQ_ALL & ~32'h1);
      check_counters("erasure sliding latency", windows, code.check_mask);
      tb_info($sformatf("erasure sliding latency: worst %0d cycles over %0d attempts, %0d windows (limit %0d)", worst,
                        attempts.size(), windows, LATENCY_LIMIT));
    endtask

    // one job with the decoder idle
    static task automatic single_run(input string label, input tb_job job, output int unsigned latency);
      int unsigned count;
      bit ok;

      count = tb_scoreboard_state::received.size();
      tb_latency_state::clear();
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(5000);
      latency = 0;
      if (tb_scoreboard_state::received.size() != count + 1 || tb_latency_state::measured != 1) begin
        tb_error($sformatf("%s: no single decision for tag %0d", label, job.tag));
        return;
      end
      latency = tb_latency_state::latency[0];
    endtask

    // the same stuck job without flags, with flags all clear and with erased columns
    static task automatic test_latency_match();
      tb_code codes[2];
      tb_code code;
      tb_job job;
      logic [63:0] flags[$];
      logic [63:0] detector[8];
      int unsigned latency[3];
      string label;

      codes[0] = small_flag_code(2);
      codes[1] = small_osd_flag_code(2);
      foreach (codes[variant]) begin
        code = codes[variant];
        label = $sformatf("erasure latency match, OSD %0d", code.osd_enable);
        tb_scoreboard_state::clear_received();

        code.flag_beats = 0;
        start(code);
        make_detector(code, FRAME_STUCK, 0, detector);
        flags.delete();
        single_run(label, assemble(code, FRAME_STUCK, detector, flags, 16'h0), latency[0]);

        code.flag_beats = 2;
        reload(code);
        make_flags(code, FLAGS_NONE, flags);
        single_run(label, assemble(code, FRAME_STUCK, detector, flags, 16'h0), latency[1]);
        make_flags(code, FLAGS_RANDOM, flags);
        single_run(label, assemble(code, FRAME_STUCK, detector, flags, 16'h0), latency[2]);
        if (latency[0] != latency[1] || latency[0] != latency[2])
          tb_error($sformatf("%s: latency %0d without flags, %0d with clear flags, %0d erased", label, latency[0],
                             latency[1], latency[2]));
        tb_info($sformatf("%s: latency %0d without flags, %0d with clear flags, %0d erased", label, latency[0],
                          latency[1], latency[2]));
        check_counters(label, code.osd_enable ? 3 : 0, code.check_mask);
      end
    endtask

    // iteration one for a clean erased window, the limit, and every erasure counter
    static task automatic test_limit();
      tb_code code;
      tb_job job;
      logic [63:0] flags[$];
      bit ok;

      code = small_osd_flag_code(2);
      code.check_mask = 16'h0003;
      start(code);

      for (int limit = 0; limit < 4; limit++) begin
        code.erasure_limit = (limit == 3) ? ERASED_MAX : limit;
        reload(code);
        for (int index = 0; index < 6; index++) begin
          make_flags(code, (index % 3 == 0) ? FLAGS_NONE : (index % 3 == 1) ? FLAGS_ONE : FLAGS_RANDOM, flags);
          job = flag_job(code, (index < 3) ? FRAME_ZERO : (index == 4) ? FRAME_STUCK : FRAME_SOLVED, index % 6, flags,
                         (index == 5) ? 16'h0001 : 16'h0);
          tb_lib::expect_job(job);
          tb_lib::send_job(job, 0, ok);
          tb_lib::drain(5000);
        end
      end
      check_counters("erasure limit", osd_runs_of(code), code.check_mask);

      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      check_counters("erasure limit, cleared", 0, code.check_mask);
    endtask

    // framing errors on flag beats

    static task automatic test_frame_errors();
      tb_code code;
      tb_job job;
      tb_job good;
      logic [63:0] flags[$];
      logic [15:0] outcome;
      bit ok;

      code = small_flag_code(2);
      start(code);

      for (int beat = 1; beat < int'(code.beats() - 1); beat++) begin
        if (beat % code.round_beats() < code.beats_per_round) continue;

        // TLAST early on a flag beat, the outcome word is kept
        job = new_job(code, FRAME_ZERO, FLAGS_RANDOM);
        outcome = 16'(rand32());
        job.last[beat] = 1'b1;
        job.user[beat][TUSER_W-1:TAG_W+ROUND_W] = outcome;
        tb_expect::expect_beat(job.frame_error_beat(outcome), BEAT_ALL);
        tb_lib::send_beats(job, 0, beat + 1, ok);
        good = new_job(code, FRAME_STUCK, FLAGS_RANDOM);
        tb_lib::expect_job(good);
        tb_lib::send_job(good, 0, ok);
        tb_lib::drain(5000);
        tb_lib::check_reg(REG_IRQ_STATUS, IRQ_FRAME, IRQ_FRAME);
        tb_lib::write_reg(REG_IRQ_STATUS, IRQ_FRAME);

        // round index change inside the flag beats of a round
        job = new_job(code, FRAME_ZERO, FLAGS_ONE);
        job.user[beat][TAG_W+ROUND_W-1:TAG_W] = job.user[beat][TAG_W+ROUND_W-1:TAG_W] ^ 3'd1;
        tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::send_job(job, 0, ok);
        good = new_job(code, FRAME_ZERO, FLAGS_ONE);
        tb_lib::expect_job(good);
        tb_lib::send_job(good, 0, ok);
        tb_lib::drain(5000);
        tb_lib::check_reg(REG_IRQ_STATUS, IRQ_FRAME, IRQ_FRAME);
        tb_lib::write_reg(REG_IRQ_STATUS, IRQ_FRAME);
      end

      // no TLAST on the last flag beat
      job = new_job(code, FRAME_STUCK, FLAGS_RANDOM);
      job.last[job.beats-1] = 1'b0;
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      tb_lib::send_job(job, 0, ok);
      good = new_job(code, FRAME_ZERO, FLAGS_NONE);
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);
      tb_lib::drain(5000);
      tb_lib::check_reg(REG_IRQ_STATUS, IRQ_FRAME, IRQ_FRAME);

      // detector beats alone, the second one breaks the round index
      code.flag_beats = 0;
      make_flags(code, FLAGS_NONE, flags);
      job = flag_job(code, FRAME_ZERO, 0, flags, 16'h0);
      code.flag_beats = 2;
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      job.last[job.beats-1] = 1'b0;
      tb_lib::send_job(job, 0, ok);
      good = new_job(code, FRAME_ZERO, FLAGS_RANDOM);
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);
      tb_lib::drain(5000);
      check_counters("erasure frame errors", 0, code.check_mask);
    endtask

    // reset or flush inside round 0
    static task automatic test_reset_flush();
      tb_code code;
      tb_job job;
      tb_job next[$];
      int unsigned split;
      bit flush;
      bit ok;
      string label;

      code = small_flag_code(2);
      start(code);
      for (int round = 0; round < 6; round++) begin
        flush = round % 2;
        split = 1 + (round / 2) % (code.round_beats() - 1);
        label = $sformatf("erasure %s after %0d beats of round 0", flush ? "flush" : "reset", split);
        tb_scoreboard_state::clear_received();

        job = new_job(code, FRAME_STUCK, FLAGS_RANDOM);
        tb_lib::send_beats(job, 0, split, ok);
        tb_lib::cycles(4);
        if (flush) begin
          tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
          tb_lib::write_reg(REG_CMD, CMD_FLUSH);
          tb_lib::drain(2000);
        end else begin
          tb_reset::apply(rand_range(1, 4), rand_range(1, 8));
          tb_scoreboard_state::clear_received();
          tb_tests_osd::fill_support(code, 1'b0);
          load(code);
          tb_lib::commit(1'b0);
          tb_lib::set_enable(1'b1);
          tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
        end

        // rest of the job, then jobs decided in order
        next.delete();
        next.push_back(new_job(code, FRAME_ZERO, FLAGS_ONE));
        next.push_back(new_job(code, FRAME_STUCK, FLAGS_NONE));
        next.push_back(new_job(code, FRAME_ZERO, FLAGS_NONE));
        foreach (next[index]) tb_lib::expect_job(next[index]);
        tb_lib::send_beats(job, split, job.beats - split, ok);
        foreach (next[index]) tb_lib::send_job(next[index], rand_range(0, 3), ok);
        tb_lib::drain(5000);
        if (tb_scoreboard_state::received.size() != 4)
          tb_error($sformatf("%s: %0d decisions, expected 4", label, tb_scoreboard_state::received.size()));
        if (!flush) check_counters(label, 0, code.check_mask);
      end
    endtask

    // commit rule 10, and FB = 0 written alone
    static task automatic test_off();
      tb_code code;
      tb_job job;
      logic [31:0] value;
      logic [63:0] flags[$];
      bit error;
      bit ok;

      code = small_flag_code(2);
      start(code);
      job = new_job(code, FRAME_ZERO, FLAGS_ONE);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(2000);

      // a source of a column below NB past ROUNDS x FB, then too many flag words
      tb_lib::write_reg(tb_lib::source_addr(0), 32'h1 | (32'(code.rounds * code.flag_beats) << 8));
      tb_lib::commit(1'b1);
      tb_lib::check_reg(REG_COMMIT_ERROR, 32'(1) << CERR_ERASURE, '1);
      tb_lib::write_reg(tb_lib::source_addr(0), code.source_value(0));
      if (FW_MAX / code.rounds + 1 < (1 << FB_W)) begin
        tb_lib::write_reg(REG_CFG_ERASURE, 32'(FW_MAX / code.rounds + 1) | (code.erasure_word() & ~32'h1F));
        tb_lib::commit(1'b1);
        tb_lib::check_reg(REG_COMMIT_ERROR, 32'(1) << CERR_ERASURE, '1);
      end
      tb_lib::write_reg(REG_CFG_ERASURE, code.erasure_word());

      // the active bank still frames with flag beats
      job = new_job(code, FRAME_ZERO, FLAGS_ONE);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(2000);

      // sources past NB_MAX read 0 and ignore writes
      if (NB_MAX < 24) begin
        tb_lib::write_reg(tb_lib::source_addr(NB_MAX), 32'h0000_0101);
        tb_lib::check_reg(tb_lib::source_addr(NB_MAX), 32'h0, '1);
      end

      // sources of columns at or above NB are not checked
      if (code.nb < NB_MAX) begin
        tb_lib::write_reg(tb_lib::source_addr(code.nb), 32'h1 | (32'((1 << FLAG_W) - 1) << 8));
        tb_lib::commit(1'b0);
      end

      // FB = 0 alone, with every source past the flag words
      for (int column = 0; column < int'(code.nb); column++)
        tb_lib::write_reg(tb_lib::source_addr(column), 32'h1 | (32'((1 << FLAG_W) - 1) << 8));
      tb_lib::write_reg(REG_CFG_ERASURE, code.erasure_word() & ~32'h1F);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error("erasure off: commit refused");
      tb_lib::wait_commit(value);
      tb_lib::read_reg(REG_COMMIT_ERROR, value);
      if (value != 0) tb_error($sformatf("erasure off: FB = 0 gave COMMIT_ERROR %h", value));

      code.flag_beats = 0;
      for (int index = 0; index < 3; index++) begin
        job = flag_job(code, (index == 1) ? FRAME_STUCK : FRAME_ZERO, 0, flags, 16'(rand32()) & ~16'(code.check_mask));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
      end
      tb_lib::drain(5000);
      check_counters("erasure off", 0, code.check_mask);
    endtask

    // a commit that changes FB while a job of the old bank is open
    static task automatic test_code_switch();
      tb_code codes[3];
      tb_code next_code;
      tb_job job;
      tb_job next;
      logic [31:0] value;
      int unsigned split;
      bit error;
      bit ok;

      codes[0] = small_flag_code(2);
      codes[1] = small_flag_code(0);
      codes[2] = small_flag_code(1);
      start(codes[0]);
      for (int index = 0; index < 6; index++) begin
        next_code = codes[(index + 1) % 3];
        job = new_job(codes[index%3], FRAME_ZERO, FLAGS_RANDOM);
        split = rand_range(1, job.beats - 1);
        load(next_code);
        tb_lib::expect_job(job);
        tb_lib::send_beats(job, 0, split, ok);
        tb_lib::cycles(3);
        tb_apb::write(REG_CMD, CMD_COMMIT, error);
        if (error) tb_error("erasure code switch: commit refused");
        tb_lib::cycles(MB_MAX + 6);

        // the open job keeps the framing of its own bank
        tb_lib::send_beats(job, split, job.beats - split, ok);
        next = new_job(next_code, (index % 2) ? FRAME_STUCK : FRAME_ZERO, FLAGS_RANDOM);
        tb_lib::expect_job(next);
        tb_lib::send_job(next, 0, ok);
        tb_lib::drain(5000);
        tb_lib::wait_commit(value);
        tb_lib::check_reg(REG_COMMIT_ERROR, 32'h0, '1);
        tb_lib::check_reg(REG_CFG_ERASURE, next_code.erasure_word(), ERASURE_FIELDS);
      end
      check_counters("erasure code switch", 0, codes[0].check_mask);
    endtask

    static task automatic test_backpressure();
      tb_code code;
      tb_job job;
      int unsigned stalls;
      bit ok;

      code = small_osd_flag_code(2);
      code.deadline = code.osd_job_cycles() + 4;
      start(code);
      tb_sequencer_state::mode = READY_STALLED;
      tb_aggregator_state::clear_stats();
      fork
        begin
          for (int index = 0; index < 12; index++) begin
            case (index % 3)
              0: job = new_job(code, FRAME_SOLVED, FLAGS_RANDOM);
              1: job = new_job(code, FRAME_ZERO, (index % 2) ? FLAGS_ONE : FLAGS_NONE);
              default: job = new_job(code, FRAME_STUCK, FLAGS_RANDOM);
            endcase
            tb_lib::expect_job(job);
            tb_lib::send_job(job, 0, ok);
          end
        end
        begin
          tb_lib::cycles(2000);
          if (tb_scoreboard_state::received.size() != 0)
            tb_error("erasure backpressure: a decision left while TREADY was low");
          stalls = tb_aggregator_state::stall_cycles;
          if (stalls < 1000) tb_error($sformatf("erasure backpressure: aggregator stalled for only %0d cycles", stalls));
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);

      tb_sequencer_state::mode = READY_RANDOM;
      tb_sequencer_state::ready_percent = 20;
      for (int index = 0; index < 10; index++) begin
        job = new_job(code, (index % 2) ? FRAME_STUCK : FRAME_SOLVED, (index % 4 == 0) ? FLAGS_NONE : FLAGS_RANDOM);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
      end
      tb_lib::drain(20000);
      tb_sequencer_state::mode = READY_ALWAYS;
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("erasure backpressure: %0d jobs timed out", tb_scoreboard_state::timeouts));
      check_counters("erasure backpressure", osd_runs_of(code), code.check_mask);
    endtask

    static task automatic check_reset_values(input string label, input logic [31:0] erasure_word,
                                             input logic [31:0] source_word);
      logic [31:0] value;
      tb_lib::check_reg(REG_ID, ID_VALUE, '1);
      tb_lib::read_reg(REG_CFG_ERASURE, value);
      if (value !== erasure_word) tb_error($sformatf("%s: CFG_ERASURE %h, expected %h", label, value, erasure_word));
      tb_lib::read_reg(tb_lib::source_addr(0), value);
      if (value !== source_word) tb_error($sformatf("%s: CFG_ERASURE_SOURCE_0 %h, expected %h", label, value, source_word));
      for (int column = 1; column < NB_MAX; column++) tb_lib::check_reg(tb_lib::source_addr(column), 32'h0, '1);
      tb_lib::check_reg(REG_STAT_ERASED, 32'h0, '1);
      tb_lib::check_reg(REG_STAT_ERASED_ACCEPTS, 32'h0, '1);
      tb_lib::check_reg(REG_STAT_LIMIT_REJECTS, 32'h0, '1);
      for (int index = 0; index < ERASED_HIST_BINS; index++)
        tb_lib::check_reg(APB_ADDR_W'(REG_ERASED_HIST_BASE + 4 * index), 32'h0, '1);
      tb_lib::check_reg(REG_STATUS, 32'h0, 32'h1F);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, '1);
    endtask

    // an access to a new register in the first cycle after reset, with a flagged job in flight before it
    static task automatic test_first_cycle();
      tb_code code;
      tb_job job;
      tb_job first;
      logic [APB_ADDR_W-1:0] addresses[$];
      logic [31:0] erasure_word;
      logic [31:0] source_word;
      logic [31:0] value;
      logic [31:0] written;
      bit writes[$];
      bit refused;
      bit error;
      bit ok;
      string label;

      addresses = '{REG_CFG_ERASURE, tb_lib::source_addr(0), REG_CFG_ERASURE, tb_lib::source_addr(0),
                    REG_STAT_ERASED, REG_STAT_ERASED_ACCEPTS, REG_STAT_LIMIT_REJECTS, REG_STAT_ERASED,
                    REG_ERASED_HIST_BASE, APB_ADDR_W'(REG_ERASED_HIST_BASE + 4 * (ERASED_HIST_BINS - 1)),
                    REG_ERASED_HIST_BASE};
      writes = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1};

      code = small_flag_code(2);
      start(code);
      foreach (addresses[index]) begin
        job = new_job(code, FRAME_STUCK, FLAGS_RANDOM);
        tb_lib::expect_job(job);
        tb_lib::send_beats(job, 0, rand_range(1, job.beats), ok);
        tb_lib::cycles(rand_range(0, code.job_cycles()));
        tb_reset::apply(rand_range(1, 5), rand_range(1, 8));
        tb_scoreboard_state::clear_received();
        first = new_job(code, FRAME_ZERO, FLAGS_ONE);
        tb_stream::present(first.data[0], first.user[0], first.last[0]);

        erasure_word = ERASURE_RESET;
        source_word = 32'h0;
        refused = addresses[index] != REG_CFG_ERASURE && addresses[index] != tb_lib::source_addr(0);
        label = $sformatf("erasure first cycle, %s %h", writes[index] ? "write" : "read", addresses[index]);
        if (writes[index]) begin
          written = 32'hFFFF_FFFF;
          if (addresses[index] == REG_CFG_ERASURE) begin
            written = code.erasure_word();
            erasure_word = written;
          end
          if (addresses[index] == tb_lib::source_addr(0)) begin
            written = code.source_value(0) | 32'hFFFF_E0FE;
            source_word = code.source_value(0);
          end
          tb_apb::write(addresses[index], written, error);
          if (error !== refused) tb_error($sformatf("%s: PSLVERR %0d, expected %0d", label, error, refused));
        end else begin
          tb_apb::read(addresses[index], value, error);
          if (error) tb_error({label, ": PSLVERR"});
          if (value !== ((addresses[index] == REG_CFG_ERASURE) ? ERASURE_RESET : 32'h0))
            tb_error($sformatf("%s: read %h after reset", label, value));
        end
        if (tb_tests_ports::last_setup_cycle != tb_tests_ports::reset_release_cycle)
          tb_error($sformatf("%s: setup phase %0d cycles after reset", label,
                             tb_tests_ports::last_setup_cycle - tb_tests_ports::reset_release_cycle));
        check_reset_values(label, erasure_word, source_word);
        tb_stream::wait_accept(30, ok);
        if (ok) tb_error({label, ": a beat was taken before the first commit"});

        // the first commit takes what the first access wrote
        tb_lib::expect_job(first);
        fork
          begin
            tb_lib::program_code(code);
            tb_lib::program_osd(code);
            if (addresses[index] != REG_CFG_ERASURE || !writes[index])
              tb_lib::write_reg(REG_CFG_ERASURE, code.erasure_word());
            for (int column = 0; column < NB_MAX; column++) begin
              if (column != 0 || addresses[index] != tb_lib::source_addr(0) || !writes[index])
                tb_lib::write_reg(tb_lib::source_addr(column), code.source_value(column));
            end
            tb_lib::commit(1'b0);
            tb_lib::set_enable(1'b1);
          end
          tb_stream::wait_accept(0, ok);
        join
        tb_lib::send_beats(first, 1, first.beats - 1, ok);
        tb_lib::drain(3000);
        check_counters(label, 0, code.check_mask);
        if (error_count != 0) break;
      end
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "erasure_latency": test_latency();
        "erasure_sliding_latency": test_sliding_latency();
        "erasure_latency_match": test_latency_match();
        "erasure_limit": test_limit();
        "erasure_frame_errors": test_frame_errors();
        "erasure_reset_flush": test_reset_flush();
        "erasure_off": test_off();
        "erasure_code_switch": test_code_switch();
        "erasure_backpressure": test_backpressure();
        "erasure_first_cycle": test_first_cycle();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
