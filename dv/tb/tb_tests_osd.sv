package tb_tests_osd_pkg;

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
  localparam logic [31:0] IRQ_TIMEOUT = 32'h10;
  localparam logic [31:0] OSD_RESET = 32'h0004_0000 | (32'((K_MAX < 32) ? K_MAX : 32) << 8);
  localparam logic [31:0] OSD_LIMITS_RESET = 32'h1FFF_0000;
  localparam int unsigned LATENCY_LIMIT = 448;
  localparam int unsigned JOB_PERIOD = 512;
  localparam int unsigned ROUND_PERIOD = 64;
  localparam int unsigned DEADLINE_MAX = 4095;
  localparam int unsigned COUNT_DECISIONS = 0;
  localparam int unsigned COUNT_ACCEPTS = 1;
  localparam int unsigned COUNT_CONVERGED = 2;
  localparam int unsigned COUNT_FRAME_ERRORS = 3;
  localparam int unsigned COUNT_TIMEOUTS = 4;

  class tb_tests_osd;

    static int unsigned tag = 0;

    static function bit full_size_build();
      return MB_MAX >= 8 && NB_MAX >= 24 && Z_MAX >= 64 && SLOTS >= 12 && K_MAX >= 32;
    endfunction

    // stimulus

    // every prior is zero, so belief propagation never converges on a nonzero syndrome and the
    // candidates are columns 0 to K' - 1 in index order (every key is 0). an error on candidate
    // columns is then solved at cost 0, and with no logicals loaded its decision keeps confidence
    // 127 and correction 0
    static function tb_code osd_code(input tb_code base, input int unsigned k, input int unsigned order);
      tb_code code;
      code = base;
      code.prior = 0;
      code.osd_enable = 1'b1;
      code.osd_accept = 1'b1;
      code.osd_k = k;
      code.osd_order = order;
      return code;
    endfunction

    static function tb_code small_osd_code(input int unsigned k);
      tb_code code;
      code = osd_code(small_code(1), k, 4);
      code.iter_cap = 8;
      return code;
    endfunction

    static function int unsigned candidates(input tb_code code);
      return (code.osd_k < code.nb * code.z) ? code.osd_k : code.nb * code.z;
    endfunction

    // checks of column n = c Z + i, as detector bits
    static function void add_column(input tb_code code, input int unsigned column, inout logic [63:0] detector[8]);
      int unsigned block;
      int unsigned lane;
      block = column / code.z;
      lane = column % code.z;
      for (int row = 0; row < int'(code.mb); row++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (code.slot_valid[row][slot] && code.slot_col[row][slot] == block)
            detector[row][(lane + code.z - code.slot_shift[row][slot]) % code.z] ^= 1'b1;
        end
      end
    endfunction

    // 1 when every error column is a candidate, 0 when a syndrome bit lies on a check that no
    // candidate reaches; anything else needs the model
    static function bit solvable(input tb_code code, input int unsigned columns[$], input logic [63:0] detector[8]);
      logic [63:0] reached[8];
      bit all_candidates;
      all_candidates = 1'b1;
      foreach (columns[index]) if (columns[index] >= candidates(code)) all_candidates = 1'b0;
      if (all_candidates) return 1'b1;
      for (int row = 0; row < 8; row++) reached[row] = '0;
      for (int column = 0; column < int'(candidates(code)); column++) add_column(code, column, reached);
      for (int row = 0; row < 8; row++) begin
        if ((detector[row] & ~reached[row]) != 0) return 1'b0;
      end
      tb_error("stimulus: the testbench cannot tell whether OSD solves this error");
      return 1'b0;
    endfunction

    static function logic [63:0] osd_beat(input tb_code code, input int unsigned job_tag, input logic [15:0] outcome,
                                          input bit solved);
      bit accept;
      if (!(code.osd_enable && solved))
        return make_beat(job_tag, 1'b0, 1'b0, STATUS_DECODED, code.iter_cap, CONF_FULL, 0, outcome);
      accept = code.osd_accept && ((outcome & code.check_mask[15:0]) == 0) && CONF_FULL >= code.osd_threshold;
      return with_osd(make_beat(job_tag, accept, 1'b0, STATUS_DECODED, code.iter_cap, CONF_FULL, 0, outcome), 1'b1);
    endfunction

    // a job whose syndrome is an error on the given columns
    static function tb_job error_job(input tb_code code, input int unsigned columns[$], input logic [15:0] outcome);
      tb_job job;
      logic [63:0] detector[8];
      logic [63:0] raw[8];
      logic [63:0] active;
      job = new();
      job.tag = tag & 8'hFF;
      tag++;
      job.kind = JOB_STUCK;
      job.outcome = outcome;
      job.beats = code.beats();
      active = lane_mask(code.z);
      for (int k = 0; k < 8; k++) detector[k] = '0;
      foreach (columns[index]) add_column(code, columns[index], detector);
      for (int k = 0; k < int'(job.beats); k++) begin
        raw[k] = detector[k];
        if (k >= int'(code.beats_per_round)) raw[k] ^= raw[k-code.beats_per_round];
        job.data[k] = (raw[k] & active) | (rand64() & ~active);
        job.user[k] = {16'(rand32()), 3'((k / code.beats_per_round) % 8), 8'(job.tag)};
        job.last[k] = (k == job.beats - 1);
      end
      job.user[job.beats-1][TUSER_W-1:TAG_W+ROUND_W] = outcome;
      job.expected = osd_beat(code, job.tag, outcome, solvable(code, columns, detector));
      job.expected_mask = BEAT_ALL;
      return job;
    endfunction

    static function tb_job solved_job(input tb_code code, input int unsigned column);
      int unsigned columns[$];
      columns.push_back(column);
      return error_job(code, columns, 16'(rand32()) & ~16'(code.check_mask));
    endfunction

    // block-rows 0 and 1 are equal and their detector rows differ, so no column sum reaches the syndrome
    static function tb_job failed_job(input tb_code code);
      tb_job job;
      job = tb_lib::new_job(code, tag, JOB_STUCK, 16'(rand32()));
      tag++;
      return job;
    endfunction

    static function tb_job zero_job(input tb_code code);
      tb_job job;
      job = tb_lib::new_job(code, tag, JOB_ZERO, 16'(rand32()));
      tag++;
      return job;
    endfunction

    // configuration

    // support words of every logical, loaded or not; a random fill stands for the table contents
    // that reset leaves
    static task automatic fill_support(input tb_code code, input bit random_fill);
      for (int column = 0; column < int'(code.nb); column++) begin
        for (int logical = 0; logical < LOGICALS; logical++) begin
          for (int half = 0; half < int'((code.z + 31) / 32); half++)
            tb_lib::write_reg(APB_ADDR_W'(REG_CFG_SUPPORT_BASE + 128 * column + 8 * logical + 4 * half),
                              random_fill ? rand32() : 32'h0);
        end
      end
    endtask

    static task automatic load(input tb_code code);
      tb_lib::program_code(code);
      tb_lib::program_osd(code);
    endtask

    static task automatic start(input tb_code code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      fill_support(code, 1'b0);
      load(code);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
    endtask

    static task automatic reload(input tb_code code);
      load(code);
      tb_lib::commit(1'b0);
    endtask

    static task automatic wait_until(input longint unsigned cycle);
      while (tb_clock::cycle < cycle) @(tb_clock::tick);
    endtask

    // statistics

    // every counter from a snapshot; the OSD accepts and both histograms follow from the decisions
    // received since the last clear, because a solved zero-prior job costs 0
    static task automatic check_counters(input string label, input int unsigned runs, input int unsigned check_mask);
      decision_beat_t beat;
      int unsigned expected[STAT_COUNTERS];
      int unsigned solved;
      int unsigned accepts;
      int unsigned conf_bins[HIST_BINS];
      int unsigned cost_count;
      logic [31:0] value;

      for (int index = 0; index < STAT_COUNTERS; index++) expected[index] = 0;
      for (int index = 0; index < HIST_BINS; index++) conf_bins[index] = 0;
      solved = 0;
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
        if (beat.status == STATUS_DECODED && beat.osd) begin
          solved++;
          if ((beat.corrected & check_mask[15:0]) == 0) begin
            conf_bins[beat.confidence>>3]++;
            cost_count++;
          end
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

    // one job with the decision stream open and the decoder idle
    static task automatic single_run(input tb_job job, output int unsigned latency, output bit timed_out);
      bit ok;
      int unsigned count;
      decision_beat_t beat;

      count = tb_scoreboard_state::received.size();
      tb_latency_state::clear();
      tb_expect::expect_either(job.expected, BEAT_ALL, job.timeout_beat(), BEAT_ALL);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(5000);

      latency = 0;
      timed_out = 1'b0;
      if (tb_scoreboard_state::received.size() != count + 1 || tb_latency_state::measured != 1) begin
        tb_error($sformatf("single run: no single decision for tag %0d", job.tag));
        return;
      end
      beat = tb_scoreboard_state::received[count];
      timed_out = (beat.status == STATUS_TIMEOUT);
      latency = tb_latency_state::latency[0];
    endtask

    // latency and period at full size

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
          tb_error($sformatf("%s: decision %0d after %0d cycles, above J_OSD(b) = %0d", label, index,
                             tb_latency_state::latency[index], bound));
        if (tb_latency_state::latency[index] > worst) worst = tb_latency_state::latency[index];
      end
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("%s: %0d timeouts", label, tb_scoreboard_state::timeouts));
    endtask

    // solved and failed jobs in turn, one every 512 cycles; returns the worst latency
    static task automatic periodic_jobs(input tb_code code, input int unsigned jobs, input string label,
                                        output int unsigned worst);
      tb_job job;
      bit ok;
      longint unsigned first;
      start(code);
      tb_latency_state::clear();
      tb_scoreboard_state::timeouts = 0;
      first = tb_aggregator_state::cycle;
      for (int index = 0; index < int'(jobs); index++) begin
        job = (index % 2 == 0) ? solved_job(code, (7 * index + 3) % candidates(code)) : failed_job(code);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        while (tb_aggregator_state::cycle < first + (index + 1) * JOB_PERIOD) @(tb_clock::tick);
      end
      tb_lib::drain(5000);
      check_latency(label, jobs, code.osd_job_cycles(), worst);
      check_counters(label, jobs, code.check_mask);
      tb_info($sformatf("%s: worst %0d cycles over %0d jobs (limit %0d, J(b) %0d, O(b) %0d, J_OSD(b) %0d)", label,
                        worst, tb_latency_state::measured, LATENCY_LIMIT, code.job_cycles(), code.osd_cycles(),
                        code.osd_job_cycles()));
    endtask

    static task automatic test_latency();
      tb_code code;
      int unsigned worst;

      if (!full_size_build()) begin
        tb_error("osd latency: needs the full-size build");
        return;
      end
      code = osd_code(full_code(1), 32, 4);
      periodic_jobs(code, 8, "osd latency, cap 32, K 32", worst);
    endtask

    // eight rounds of one beat, one beat every 64 cycles
    static task automatic test_period();
      tb_code code;
      tb_job job;
      bit ok;
      int unsigned jobs;
      int unsigned worst;
      longint unsigned first;

      if (!full_size_build()) begin
        tb_error("osd period: needs the full-size build");
        return;
      end
      code = osd_code(full_code(8), 32, 4);
      start(code);
      tb_throughput_state::clear();
      tb_latency_state::clear();
      tb_aggregator_state::clear_stats();
      jobs = 6;
      first = tb_aggregator_state::cycle + 2;
      for (int index = 0; index < int'(jobs); index++) begin
        job = (index % 2 == 0) ? solved_job(code, 5 * index + 1) : failed_job(code);
        tb_lib::expect_job(job);
        for (int beat = 0; beat < 8; beat++) begin
          while (tb_aggregator_state::cycle < first + (index * 8 + beat) * ROUND_PERIOD) @(tb_clock::tick);
          tb_stream::present(job.data[beat], job.user[beat], job.last[beat]);
          tb_stream::wait_accept(0, ok);
        end
      end
      tb_lib::drain(5000);
      tb_throughput_state::report();
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("osd period: the aggregator stalled for %0d cycles (worst beat %0d)",
                           tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      if (tb_throughput_state::jobs != jobs || tb_throughput_state::decisions != jobs)
        tb_error($sformatf("osd period: %0d jobs and %0d decisions, expected %0d", tb_throughput_state::jobs,
                           tb_throughput_state::decisions, jobs));
      if (tb_throughput_state::min_interval != JOB_PERIOD || tb_throughput_state::max_interval != JOB_PERIOD)
        tb_error($sformatf("osd period: last beats accepted %0d to %0d cycles apart, sent %0d apart",
                           tb_throughput_state::min_interval, tb_throughput_state::max_interval, JOB_PERIOD));
      check_latency("osd period", jobs, code.osd_job_cycles(), worst);
      check_counters("osd period", jobs, code.check_mask);
      tb_info($sformatf("osd period: one job every %0d cycles, worst latency %0d", tb_throughput_state::max_interval,
                        worst));
    endtask

    // window mode with OSD is measured at caps 32 and 24, at K 32 and 8, and with OSD off
    static task automatic measure_jobs(input tb_code code, input int unsigned jobs, output int unsigned latency[$]);
      tb_job job;
      bit ok;
      longint unsigned first;
      reload(code);
      tb_latency_state::clear();
      first = tb_aggregator_state::cycle;
      for (int index = 0; index < int'(jobs); index++) begin
        job = (index % 2 == 0) ? failed_job(code) : solved_job(code, index);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        while (tb_aggregator_state::cycle < first + (index + 1) * JOB_PERIOD) @(tb_clock::tick);
      end
      tb_lib::drain(5000);
      latency = tb_latency_state::latency;
      if (latency.size() != jobs) tb_error($sformatf("osd iteration: %0d of %0d jobs measured", latency.size(), jobs));
    endtask

    static task automatic compare_runs(input string label, input int unsigned first[$], input int unsigned second[$],
                                       input int expected_difference, output int difference);
      difference = 0;
      if (first.size() == 0 || first.size() != second.size()) return;
      difference = int'(first[0]) - int'(second[0]);
      foreach (first[index]) begin
        if (int'(first[index]) - int'(second[index]) != difference)
          tb_error($sformatf("%s: job %0d took %0d and %0d cycles, not %0d apart like job 0", label, index,
                             first[index], second[index], difference));
      end
      if (expected_difference >= 0 && difference != expected_difference)
        tb_error($sformatf("%s: latencies %0d cycles apart, expected %0d", label, difference, expected_difference));
    endtask

    static task automatic test_iteration();
      tb_code code;
      int unsigned reference[$];
      int unsigned other[$];
      int difference;
      int unsigned step;

      if (!full_size_build()) begin
        tb_error("osd iteration: needs the full-size build");
        return;
      end
      code = osd_code(full_code(1), 32, 4);
      start(code);
      step = max2(code.mb, PIPE_DEPTH);
      measure_jobs(code, 4, reference);

      code.iter_cap = 24;
      measure_jobs(code, 4, other);
      compare_runs("osd iteration, cap 32 against 24", reference, other, 8 * step, difference);
      tb_info($sformatf("osd iteration: iteration length %0d cycles (%0d expected) with OSD enabled", difference / 8,
                        step));

      code.iter_cap = 32;
      code.osd_k = 8;
      measure_jobs(code, 4, other);
      compare_runs("osd iteration, K 32 against 8", reference, other, (32 - 8) + 2 * (4 - 1), difference);
      tb_info($sformatf("osd iteration: K 32 takes %0d cycles more than K 8", difference));

      code.osd_k = 32;
      code.osd_enable = 1'b0;
      measure_jobs(code, 4, other);
      compare_runs("osd iteration, OSD on against off", reference, other, -1, difference);
      if (difference <= 0) tb_error($sformatf("osd iteration: OSD adds %0d cycles", difference));
      tb_info($sformatf("osd iteration: OSD adds %0d cycles to a job, O(b) %0d, latency %0d with OSD", difference,
                        code.osd_cycles(), reference[0]));
      check_counters("osd iteration", 12, code.check_mask);
    endtask

    // sliding mode at full size

    static task automatic test_sliding_latency();
      tb_sliding_code code;
      tb_attempt attempts[$];
      longint unsigned ends[$];
      int unsigned middle[$];
      int unsigned windows;
      int unsigned worst;
      int unsigned index;
      longint unsigned first;
      logic [63:0] mask;
      bit ok;

      if (!full_size_build()) begin
        tb_error("osd sliding latency: needs the full-size build");
        return;
      end
      code = sliding_full_code(7, 32);
      code.osd_enable = 1'b1;
      code.osd_k = 32;
      code.osd_order = 4;
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      fill_support(code, 1'b0);
      tb_slide::load(code);
      tb_lib::program_osd(code);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      tb_scoreboard_state::timeouts = 0;
      tb_latency_state::clear();
      tb_throughput_state::clear();
      tb_aggregator_state::clear_stats();

      // every window keeps block-rows 2 and 3 apart, so OSD runs and fails in each
      mask = with_osd(decision_mask(1'b1), 1'b1);
      middle = '{0, 1, 3, 2, 4};
      windows = 0;
      foreach (middle[number]) begin
        attempts.push_back(tb_slide::new_attempt(code, tag, ATTEMPT_STUCK, middle[number], 16'(rand32())));
        tag++;
        tb_expect::expect_beat(attempts[number].expected, mask);
        windows += middle[number] + 1;
      end

      first = tb_aggregator_state::cycle + 2;
      index = 0;
      foreach (attempts[number]) begin
        for (int k = 0; k < int'(attempts[number].beats); k++) begin
          while (tb_aggregator_state::cycle < first + index * ROUND_PERIOD) @(tb_clock::tick);
          tb_stream::present(attempts[number].data[k], attempts[number].user[k], attempts[number].last[k]);
          tb_stream::wait_accept(0, ok);
          if (attempts[number].ends_window(k)) ends.push_back(tb_clock::cycle);
          index++;
        end
      end
      tb_lib::drain(5000);

      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("osd sliding latency: the aggregator stalled for %0d cycles (worst beat %0d)",
                           tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      check_latency("osd sliding latency", attempts.size(), code.job_cycles() + code.osd_cycles(), worst);
      tb_lib::cycles(4);
      tb_slide::check_window_counters("osd sliding latency", windows, 0);
      tb_lib::check_reg(REG_STAT_OSD_RUNS, 32'(windows), '1);
      tb_lib::check_reg(REG_STAT_OSD_SOLVED, 32'h0, '1);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, IRQ_ALL & ~32'h1);
      tb_info($sformatf("osd sliding latency: worst %0d cycles over %0d attempts, %0d windows (limit %0d, %s %0d, %s %0d)",
                        worst, attempts.size(), windows, LATENCY_LIMIT, "J_OSD(b)", code.job_cycles() + code.osd_cycles(),
                        "T_OSD(b)", code.window_cycles() + code.osd_cycles()));
    endtask

    // expiry in each stage of OSD

    static function string stage_name(input tb_code code, input int offset);
      int unsigned groups;
      int elimination;
      groups = (code.osd_k + OSD_GROUP - 1) / OSD_GROUP;
      elimination = code.nb + 7 + groups;
      if (offset < 0) return "before OSD";
      if (offset == 0) return "threshold key";
      if (offset <= int'(code.nb) + 5) return "selection walk";
      if (offset < elimination) return "candidate groups";
      if (offset < elimination + int'(code.osd_k)) return "elimination";
      if (offset == elimination + int'(code.osd_k)) return "elimination result";
      if (offset <= elimination + int'(code.osd_k) + 3) return "sweep";
      if (offset <= elimination + int'(code.osd_k) + 4 + int'(groups)) return "patch";
      if (offset < int'(code.osd_cycles())) return "result hold";
      return "after OSD";
    endfunction

    // the first job under a bank with the given deadline, the second under a bank with the largest
    // deadline, sent right behind it so that it queues
    static task automatic expiry_pair(input tb_job first, input tb_job second, input int unsigned deadline,
                                      output bit timed_out, output int unsigned latency);
      bit ok;
      bit error;
      int unsigned count;
      logic [31:0] value;
      decision_beat_t beat;

      tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
      tb_lib::commit(1'b0);
      tb_latency_state::clear();
      count = tb_scoreboard_state::received.size();
      tb_expect::expect_either(first.expected, BEAT_ALL, first.timeout_beat(), BEAT_ALL);
      tb_lib::expect_job(second);
      tb_lib::send_job(first, 0, ok);

      tb_lib::write_reg(REG_CFG_DEADLINE, DEADLINE_MAX);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error("osd expiry: commit refused");
      tb_lib::cycles(MB_MAX + 5);
      tb_lib::send_job(second, 0, ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);

      timed_out = 1'b0;
      latency = 0;
      if (tb_scoreboard_state::received.size() != count + 2 || tb_latency_state::measured != 2) begin
        tb_error($sformatf("osd expiry: %0d decisions at deadline %0d, expected 2",
                           tb_scoreboard_state::received.size() - count, deadline));
        return;
      end
      beat = tb_scoreboard_state::received[count];
      timed_out = (beat.status == STATUS_TIMEOUT);
      latency = tb_latency_state::latency[0];
    endtask

    // deadlines from well before OSD starts to its result; returns the first deadline with a normal
    // result, taken as the one whose expiry falls in the cycle the result is ready
    static task automatic expiry_sweep(input tb_code code, input bit solvable_first, output int first_normal);
      tb_job first;
      tb_job second;
      int unsigned reference;
      int unsigned low;
      int unsigned runs;
      int offset;
      bit timed_out;
      bit outcome[int unsigned];
      int unsigned latency[int unsigned];
      int unsigned stage_hits[string];
      string stage;

      start(code);
      runs = 0;
      first = solvable_first ? solved_job(code, 2) : failed_job(code);
      single_run(first, reference, timed_out);
      runs++;
      if (timed_out) tb_error("osd expiry: timeout at the largest deadline");
      low = (reference > code.osd_cycles() + 24) ? reference - code.osd_cycles() - 24 : 0;
      for (int unsigned deadline = low; deadline <= reference; deadline++) begin
        first = solvable_first ? solved_job(code, 2 + deadline % 3) : failed_job(code);
        second = solved_job(code, deadline % 2);
        expiry_pair(first, second, deadline, outcome[deadline], latency[deadline]);
        runs += outcome[deadline] ? 1 : 2;
        if (error_count != 0) return;
      end

      first_normal = -1;
      for (int unsigned deadline = low; deadline <= reference; deadline++) begin
        if (!outcome[deadline] && first_normal < 0) first_normal = deadline;
        if (first_normal >= 0 && outcome[deadline])
          tb_error($sformatf("osd expiry: timeout at deadline %0d after a normal result at %0d", deadline,
                             first_normal));
      end
      if (first_normal <= int'(low)) begin
        tb_error($sformatf("osd expiry: no timeout below the first normal deadline %0d (swept from %0d)", first_normal,
                           low));
        return;
      end

      // offset 0 is the cycle OSD starts, O(b) the cycle its result is ready
      for (int unsigned deadline = low; deadline <= reference; deadline++) begin
        offset = int'(deadline) - first_normal + int'(code.osd_cycles());
        stage = stage_name(code, offset);
        if (!outcome[deadline] && latency[deadline] != reference)
          tb_error($sformatf("osd expiry: normal result after %0d cycles at deadline %0d, %0d at the largest",
                             latency[deadline], deadline, reference));
        if (outcome[deadline] && latency[deadline] > reference - first_normal + deadline + 8)
          tb_error($sformatf("osd expiry: timeout in the %s (OSD cycle %0d) decided %0d cycles after the last beat, %s %0d",
                             stage, offset, latency[deadline], "limit", reference - first_normal + deadline + 8));
        if (outcome[deadline]) begin
          if (stage_hits.exists(stage)) stage_hits[stage]++;
          else stage_hits[stage] = 1;
        end
      end
      foreach (stage_hits[name]) tb_info($sformatf("osd expiry, K %0d: %0d timeouts in the %s", code.osd_k,
                                                   stage_hits[name], name));
      if (low > first_normal - code.osd_cycles() - 1)
        tb_error($sformatf("osd expiry: the sweep from deadline %0d misses the start of OSD at %0d", low,
                           first_normal - code.osd_cycles()));
      tb_info($sformatf("osd expiry, K %0d: latency %0d, first normal result at deadline %0d, O(b) %0d", code.osd_k,
                        reference, first_normal, code.osd_cycles()));
      check_counters($sformatf("osd expiry, K %0d", code.osd_k), runs, code.check_mask);
    endtask

    static task automatic test_expiry();
      tb_code code;
      int first_normal;
      code = small_osd_code(6);
      expiry_sweep(code, 1'b1, first_normal);
      if (error_count != 0) return;
      code = small_osd_code(1);
      code.osd_order = 0;
      expiry_sweep(code, 1'b0, first_normal);
    endtask

    // settings whose J(b) + O(b) exceeds DEADLINE(b)

    // the first normal deadline of a job, found by lowering the deadline one cycle at a time
    static task automatic first_normal_deadline(input tb_code code, input int unsigned reference, output int unsigned found);
      tb_job job;
      int unsigned latency;
      bit timed_out;
      found = reference;
      for (int deadline = int'(reference); deadline >= 0; deadline--) begin
        tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
        tb_lib::commit(1'b0);
        job = solved_job(code, 4);
        single_run(job, latency, timed_out);
        if (timed_out) break;
        found = deadline;
      end
    endtask

    static task automatic test_deadline_setting();
      tb_code code;
      tb_job job;
      tb_job queued;
      tb_job zero;
      decision_beat_t beat;
      int unsigned latency_off;
      int unsigned latency_on;
      int unsigned normal_off;
      int unsigned normal_on;
      int unsigned deadlines[$];
      int unsigned timeouts;
      int unsigned runs;
      bit timed_out;
      bit expect_timeout;
      bit boundary;
      bit ok;

      // the first deadline with a normal result, with OSD off and on
      code = small_osd_code(6);
      code.osd_enable = 1'b0;
      code.deadline = DEADLINE_MAX;
      start(code);
      single_run(solved_job(code, 4), latency_off, timed_out);
      first_normal_deadline(code, latency_off, normal_off);
      code.osd_enable = 1'b1;
      reload(code);
      single_run(solved_job(code, 4), latency_on, timed_out);
      first_normal_deadline(code, latency_on, normal_on);
      tb_info($sformatf("osd deadline setting: latency %0d with OSD off, %0d with OSD on, first normal deadline %0d and %0d",
                        latency_off, latency_on, normal_off, normal_on));
      if (normal_on > code.osd_job_cycles())
        tb_error($sformatf("osd deadline setting: a deadline of %0d or more is needed, above J_OSD(b) = %0d",
                           normal_on, code.osd_job_cycles()));

      // the commit takes every setting; an idle decoder admits every job, and a busy one holds the
      // next last beat because J_OSD(b) exceeds the deadline
      deadlines = '{code.job_cycles(), (code.job_cycles() + normal_on) / 2, normal_on - 1, normal_on,
                    code.osd_job_cycles() - 1};
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
      tb_scoreboard_state::clear_received();
      if (error_count != 0) return;
      foreach (deadlines[index]) begin
        code.deadline = deadlines[index];
        tb_lib::write_reg(REG_CFG_DEADLINE, 32'(code.deadline));
        tb_lib::commit(1'b0);
        expect_timeout = code.deadline < normal_on;
        tb_info($sformatf("osd deadline setting: DEADLINE %0d, J(b) + O(b) = %0d, %s expected", code.deadline,
                          code.osd_job_cycles(), expect_timeout ? "timeouts" : "normal results"));

        job = solved_job(code, 5);
        tb_expect::expect_beat(expect_timeout ? job.timeout_beat() : job.expected, BEAT_ALL);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(5000);

        // the held last beat is taken when the decoder is idle, which should start its frame as an
        // idle decoder does; one cycle either side of the first normal deadline is not predicted
        job = failed_job(code);
        queued = solved_job(code, 1);
        zero = zero_job(code);
        boundary = code.deadline + 1 >= normal_on && code.deadline <= normal_on;
        tb_expect::expect_beat(expect_timeout ? job.timeout_beat() : job.expected, BEAT_ALL);
        if (boundary) tb_expect::expect_either(queued.expected, BEAT_ALL, queued.timeout_beat(), BEAT_ALL);
        else tb_expect::expect_beat(expect_timeout ? queued.timeout_beat() : queued.expected, BEAT_ALL);
        tb_lib::expect_job(zero);
        tb_lib::send_job(job, 0, ok);
        tb_lib::send_job(queued, 0, ok);
        tb_lib::send_job(zero, 0, ok);
        tb_lib::drain(5000);
      end

      timeouts = 0;
      runs = 0;
      foreach (tb_scoreboard_state::received[index]) begin
        beat = tb_scoreboard_state::received[index];
        if (beat.status == STATUS_TIMEOUT) timeouts++;
        if (beat.status == STATUS_DECODED && beat.iterations != 0) runs++;
      end
      if (timeouts == 0) tb_error("osd deadline setting: no setting produced a timeout");
      tb_info($sformatf("osd deadline setting: %0d timeouts, %0d OSD frames decided", timeouts, runs));
      tb_lib::check_reg(REG_IRQ_STATUS, IRQ_TIMEOUT, IRQ_TIMEOUT);
      check_counters("osd deadline setting", runs, code.check_mask);
    endtask

    // flush and reset with a frame in OSD

    // cycles from a job's last beat into the middle of its OSD time, from its normal latency
    static function int unsigned inside_osd(input tb_code code, input int unsigned latency, input int step);
      return latency - code.osd_cycles() / 2 - 4 + step;
    endfunction

    static task automatic test_flush();
      tb_code code;
      tb_job job;
      tb_job partial;
      tb_job good;
      int unsigned latency;
      int unsigned runs;
      longint unsigned closed;
      bit timed_out;
      bit ok;
      logic [31:0] value;

      code = small_osd_code(6);
      start(code);
      single_run(solved_job(code, 3), latency, timed_out);
      runs = 1;
      tb_lib::write_reg(REG_IRQ_ENABLE, 32'h4);

      for (int step = -8; step <= 8; step += 4) begin
        // no job open: the flush changes nothing
        job = solved_job(code, 2);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        closed = tb_clock::cycle;
        wait_until(closed + inside_osd(code, latency, step) - 3);
        tb_lib::read_reg(REG_STATUS, value);
        if (!value[4]) tb_error($sformatf("osd flush: decoder idle %0d cycles after the last beat", tb_clock::cycle - closed));
        tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        tb_lib::drain(5000);
        runs++;
        tb_lib::cycles(3);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'h4);
        if (tb_probe::dut.irq) tb_error("osd flush: irq_o high after a flush with no job open");

        // a job open behind the frame in OSD is closed, the frame is not
        job = solved_job(code, 1);
        partial = solved_job(code, 0);
        tb_lib::expect_job(job);
        tb_expect::expect_beat(partial.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::send_job(job, 0, ok);
        closed = tb_clock::cycle;
        tb_lib::send_beats(partial, 0, 1, ok);
        wait_until(closed + inside_osd(code, latency, step) - 2);
        tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        tb_lib::drain(5000);
        runs++;
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h4, 32'h4);
        tb_lib::write_reg(REG_IRQ_STATUS, 32'h4);

        // the flushed job's last beat is dropped under discard, the next job is decoded
        tb_lib::send_beats(partial, 1, partial.beats - 1, ok);
        good = failed_job(code);
        tb_lib::expect_job(good);
        tb_lib::send_job(good, 0, ok);
        tb_lib::drain(5000);
        runs++;
      end

      check_counters("osd flush", runs, code.check_mask);
      tb_lib::check_reg(REG_STATUS, 32'h0, 32'h18);
    endtask

    static task automatic check_osd_reset_values(input string label, input logic [31:0] osd_word,
                                                 input logic [31:0] limits_word);
      logic [31:0] value;
      tb_lib::read_reg(REG_CFG_OSD, value);
      if (value !== osd_word) tb_error($sformatf("%s: CFG_OSD %h, expected %h", label, value, osd_word));
      tb_lib::read_reg(REG_CFG_OSD_LIMITS, value);
      if (value !== limits_word) tb_error($sformatf("%s: CFG_OSD_LIMITS %h, expected %h", label, value, limits_word));
      tb_lib::check_reg(REG_STAT_OSD_RUNS, 32'h0, '1);
      tb_lib::check_reg(REG_STAT_OSD_SOLVED, 32'h0, '1);
      tb_lib::check_reg(REG_STAT_OSD_ACCEPTS, 32'h0, '1);
      tb_lib::check_reg(APB_ADDR_W'(REG_OSD_CONF_HIST_BASE + 4 * (CONF_FULL >> 3)), 32'h0, '1);
      tb_lib::check_reg(REG_OSD_COST_HIST_BASE, 32'h0, '1);
      tb_lib::check_reg(REG_STATUS, 32'h0, 32'h1F);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, '1);
    endtask

    // traffic with OSD frames, reset at a point inside OSD or at random, an access to an OSD
    // register in the first cycle after it
    static task automatic test_reset();
      tb_code code;
      tb_job job;
      tb_job first;
      int unsigned latency;
      int unsigned runs;
      int unsigned pick;
      longint unsigned closed;
      logic [31:0] value;
      logic [31:0] osd_word;
      logic [31:0] limits_word;
      bit timed_out;
      bit reset_seen;
      bit error;
      bit ok;
      string label;

      code = small_osd_code(6);
      start(code);
      single_run(solved_job(code, 3), latency, timed_out);

      for (int round = 0; round < 8; round++) begin
        tb_scoreboard_state::clear_received();
        if (round % 2 == 0) begin
          // one frame, reset in the middle of its OSD time
          label = $sformatf("osd reset %0d, frame in OSD", round);
          job = solved_job(code, round % 6);
          tb_lib::send_job(job, 0, ok);
          closed = tb_clock::cycle;
          wait_until(closed + inside_osd(code, latency, 4 * (round / 2) - 6));
          tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        end else begin
          // traffic of every kind, reset at random
          label = $sformatf("osd reset %0d, in traffic", round);
          tb_sequencer_state::mode = READY_RANDOM;
          tb_sequencer_state::ready_percent = 70;
          tb_stream::gap_max = 3;
          reset_seen = 1'b0;
          fork
            begin
              do begin
                pick = rand_range(0, 2);
                job = (pick == 0) ? solved_job(code, rand_range(0, 5)) : (pick == 1) ? failed_job(code) : zero_job(code);
                tb_lib::expect_job(job);
                tb_lib::send_job(job, 0, ok);
              end while (ok && !reset_seen);
            end
            begin
              tb_lib::cycles(rand_range(50, 700));
              reset_seen = 1'b1;
              tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
            end
          join
          tb_stream::gap_max = 0;
          tb_sequencer_state::mode = READY_ALWAYS;
        end
        tb_scoreboard_state::clear_received();

        // first cycle after reset
        first = solved_job(code, 4);
        tb_stream::present(first.data[0], first.user[0], first.last[0]);
        osd_word = OSD_RESET;
        limits_word = OSD_LIMITS_RESET;
        case (round % 4)
          0: begin
            tb_apb::read(REG_CFG_OSD, value, error);
            if (error || value !== OSD_RESET)
              tb_error($sformatf("%s: first access read CFG_OSD %h with PSLVERR %0d", label, value, error));
          end
          1: begin
            osd_word = code.osd_word();
            tb_apb::write(REG_CFG_OSD, osd_word, error);
            if (error) tb_error({label, ": first access, CFG_OSD write refused"});
          end
          2: begin
            tb_apb::read(REG_STAT_OSD_RUNS, value, error);
            if (error || value !== 32'h0)
              tb_error($sformatf("%s: first access read STAT_OSD_RUNS %h with PSLVERR %0d", label, value, error));
          end
          default: begin
            limits_word = 32'h0123_0045;
            tb_apb::write(REG_CFG_OSD_LIMITS, limits_word, error);
            if (error) tb_error({label, ": first access, CFG_OSD_LIMITS write refused"});
          end
        endcase
        if (tb_tests_ports::last_setup_cycle != tb_tests_ports::reset_release_cycle)
          tb_error($sformatf("%s: setup phase %0d cycles after reset", label,
                             tb_tests_ports::last_setup_cycle - tb_tests_ports::reset_release_cycle));
        check_osd_reset_values(label, osd_word, limits_word);
        tb_stream::wait_accept(30, ok);
        if (ok) tb_error({label, ": a beat was taken before the first commit"});

        // the same bank again, then OSD frames count from zero
        tb_lib::expect_job(first);
        fork
          begin
            load(code);
            tb_lib::commit(1'b0);
            tb_lib::set_enable(1'b1);
          end
          tb_stream::wait_accept(0, ok);
        join
        tb_lib::send_beats(first, 1, first.beats - 1, ok);
        runs = 1;
        for (int index = 0; index < 4; index++) begin
          job = (index % 2 == 0) ? failed_job(code) : solved_job(code, index);
          tb_lib::expect_job(job);
          tb_lib::send_job(job, rand_range(0, 5), ok);
          runs++;
        end
        tb_lib::drain(5000);
        check_counters(label, runs, code.check_mask);
      end
    endtask

    // bank changes around OSD frames

    // commit of a new bank while a frame is in OSD
    static task automatic switch_run(input string label, input tb_code old_code, input tb_code new_code, input int unsigned column,
                                     input int unsigned latency, output int unsigned runs);
      tb_job job;
      tb_job next;
      longint unsigned closed;
      logic [31:0] value;
      logic [31:0] previous_status;
      bit error;
      bit ok;

      load(new_code);
      tb_lib::read_reg(REG_STATUS, previous_status);
      job = solved_job(old_code, column);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      closed = tb_clock::cycle;
      // a frame of a bank with OSD off is decided O(b) sooner, so the commit lands in its decoding
      wait_until(closed + inside_osd(old_code, old_code.osd_enable ? latency : latency - old_code.osd_cycles(), 0)
                 - MB_MAX - 8);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error({label, ": commit refused"});
      tb_lib::cycles(MB_MAX + 6);
      tb_lib::read_reg(REG_STATUS, value);
      if (value[1] !== 1'b1 || value[2] === previous_status[2] || value[4] !== 1'b1)
        tb_error($sformatf("%s: STATUS %h, %h before the commit, expected the new bank active, the commit busy %s",
                           label, value, previous_status, "and the decoder busy"));
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);
      runs = old_code.osd_enable ? 1 : 0;

      next = solved_job(new_code, column);
      tb_lib::expect_job(next);
      tb_lib::send_job(next, 0, ok);
      tb_lib::drain(5000);
      runs += new_code.osd_enable ? 1 : 0;
      tb_info($sformatf("%s: %s, then %s", label, beat_text(job.expected), beat_text(next.expected)));
    endtask

    static task automatic test_code_switch();
      tb_code codes[$];
      tb_code code;
      tb_job job;
      int unsigned latency;
      int unsigned runs;
      int unsigned count;
      logic [31:0] value;
      bit timed_out;
      bit error;
      bit ok;

      // enabled, disabled, K 6, K 2, accept off, both limits at the solved frame's values
      code = small_osd_code(6);
      codes.push_back(code);
      code = small_osd_code(6);
      code.osd_enable = 1'b0;
      codes.push_back(code);
      code = small_osd_code(6);
      codes.push_back(code);
      code = small_osd_code(2);
      codes.push_back(code);
      code = small_osd_code(6);
      code.osd_accept = 1'b0;
      codes.push_back(code);
      code = small_osd_code(6);
      code.osd_threshold = CONF_FULL;
      code.osd_cost_limit = 0;
      codes.push_back(code);
      code = small_osd_code(6);
      codes.push_back(code);

      start(codes[0]);
      single_run(solved_job(codes[0], 3), latency, timed_out);
      runs = 1;
      for (int index = 1; index < codes.size(); index++) begin
        switch_run($sformatf("osd code switch %0d", index), codes[index-1], codes[index], 2 + index % 2, latency, count);
        runs += count;
      end

      // a job open across the commit binds at its first beat
      code = small_osd_code(6);
      code.osd_enable = 1'b0;
      job = solved_job(codes[codes.size()-1], 3);
      tb_lib::expect_job(job);
      tb_lib::send_beats(job, 0, 1, ok);
      load(code);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error("osd code switch: commit with a job open refused");
      tb_lib::cycles(MB_MAX + 8);
      tb_lib::send_beats(job, 1, job.beats - 1, ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);
      runs++;
      job = solved_job(code, 3);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(5000);
      check_counters("osd code switch", runs, code.check_mask);
    endtask

    static task automatic test_enable_change();
      tb_code code;
      tb_job job;
      int unsigned latency;
      int unsigned runs;
      longint unsigned closed;
      logic [31:0] value;
      logic [31:0] commit_error;
      logic [31:0] words[$];
      bit enables[$];
      bit timed_out;
      bit ok;
      bit error;

      code = small_osd_code(6);
      start(code);
      single_run(solved_job(code, 3), latency, timed_out);
      runs = 1;

      // the enable flipped through commits between jobs
      enables = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1};
      foreach (enables[index]) begin
        code.osd_enable = enables[index];
        code.osd_accept = (index % 3 != 2);
        tb_lib::program_osd(code);
        tb_lib::commit(1'b0);
        job = solved_job(code, index % 6);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        job = failed_job(code);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(5000);
        if (code.osd_enable) runs += 2;
      end

      // the shadow written and CTRL.enable cleared while a frame is in OSD
      code.osd_enable = 1'b1;
      code.osd_accept = 1'b1;
      tb_lib::program_osd(code);
      tb_lib::commit(1'b0);
      job = solved_job(code, 5);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      closed = tb_clock::cycle;
      wait_until(closed + inside_osd(code, latency, 0));
      tb_lib::write_reg(REG_CFG_OSD, 32'h0);
      tb_lib::set_enable(1'b0);
      tb_lib::drain(5000);
      runs++;
      job = solved_job(code, 4);
      tb_lib::expect_job(job);
      tb_lib::send_beats(job, 0, 1, ok);
      tb_lib::cycles(100);
      tb_lib::check_reg(REG_STATUS, 32'h0, 32'h8);
      tb_lib::set_enable(1'b1);
      tb_lib::send_beats(job, 1, job.beats - 1, ok);
      tb_lib::drain(5000);
      runs++;
      tb_lib::check_reg(REG_CFG_OSD, 32'h0, '1);
      check_counters("osd enable change", runs, code.check_mask);

      // CERR_OSD is raised only with the enable set, and a good commit clears COMMIT_ERROR
      words = '{32'h0004_0001, 32'h0004_0000, 32'h0000_0001 | (32'(K_MAX + 1) << 8), 32'h0000_0000 | (32'(K_MAX + 1) << 8),
                32'h0005_0101, 32'h0005_0100, 32'h0007_3F01, 32'h0007_3F00, 32'h0004_0003 | (32'(K_MAX) << 8)};
      foreach (words[index]) begin
        value = words[index];
        tb_lib::write_reg(REG_IRQ_STATUS, 32'h3);
        tb_lib::write_reg(REG_CFG_OSD, value);
        tb_apb::write(REG_CMD, CMD_COMMIT, error);
        if (error) tb_error("osd enable change: commit write refused");
        tb_lib::wait_commit(commit_error);
        tb_lib::read_reg(REG_COMMIT_ERROR, commit_error);
        if (commit_error[CERR_W-1:0] !== (value[0] ? (1 << CERR_OSD) : 0) && index != words.size() - 1)
          tb_error($sformatf("osd enable change: CFG_OSD %h gave COMMIT_ERROR %h", value, commit_error));
        if (index == words.size() - 1 && commit_error[CERR_W-1:0] !== 0)
          tb_error($sformatf("osd enable change: CFG_OSD %h with K = K_MAX gave COMMIT_ERROR %h", value, commit_error));
        tb_lib::check_reg(REG_IRQ_STATUS, (value[0] && index != words.size() - 1) ? 32'h2 : 32'h1, 32'h3);
      end

      // a solved frame whose masked outcome bits are not zero is rejected and stays out of the histograms
      code.osd_k = K_MAX;
      code.osd_order = 1;
      code.check_mask = 16'h00F0;
      load(code);
      tb_lib::commit(1'b0);
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      runs = 0;
      for (int index = 0; index < 4; index++) begin
        int unsigned columns[$];
        columns = '{index};
        job = error_job(code, columns, (index % 2 == 0) ? 16'h0010 << index : 16'h0100 << index);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        runs++;
      end
      tb_lib::drain(5000);
      check_counters("osd enable change, check mask", runs, code.check_mask);

      // support bits of logicals that are not loaded must not reach the correction
      fill_support(code, 1'b1);
      for (int logicals = 0; logicals < 2; logicals++) begin
        code.logicals = logicals;
        for (int half = 0; half < int'((code.z + 31) / 32); half++) begin
          for (int column = 0; column < int'(code.nb); column++)
            tb_lib::write_reg(APB_ADDR_W'(REG_CFG_SUPPORT_BASE + 128 * column + 4 * half), 32'h0);
        end
        load(code);
        tb_lib::commit(1'b0);
        for (int index = 0; index < 3; index++) begin
          job = solved_job(code, index + 1);
          tb_lib::expect_job(job);
          tb_lib::send_job(job, 0, ok);
        end
        tb_lib::drain(5000);
      end
    endtask

    // decision stream stalled while OSD frames arrive
    static task automatic test_backpressure();
      tb_code code;
      tb_job job;
      int unsigned runs;
      int unsigned stalls;
      bit ok;

      code = small_osd_code(6);
      code.deadline = code.osd_job_cycles() + 4;
      start(code);
      tb_scoreboard_state::timeouts = 0;
      tb_sequencer_state::mode = READY_STALLED;
      tb_aggregator_state::clear_stats();
      runs = 0;
      fork
        begin
          for (int index = 0; index < 14; index++) begin
            case (index % 3)
              0: job = solved_job(code, index % 6);
              1: job = zero_job(code);
              default: job = failed_job(code);
            endcase
            if (index % 3 != 1) runs++;
            tb_lib::expect_job(job);
            tb_lib::send_job(job, 0, ok);
          end
        end
        begin
          tb_lib::cycles(2500);
          if (tb_scoreboard_state::received.size() != 0) tb_error("osd backpressure: a decision left while TREADY was low");
          stalls = tb_aggregator_state::stall_cycles;
          if (stalls < 1500)
            tb_error($sformatf("osd backpressure: aggregator stalled for only %0d cycles", stalls));
          tb_info($sformatf("osd backpressure: aggregator stalled %0d cycles", stalls));
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);

      // random ready while frames keep coming back to back
      tb_sequencer_state::mode = READY_RANDOM;
      tb_sequencer_state::ready_percent = 20;
      for (int index = 0; index < 12; index++) begin
        job = (index % 2 == 0) ? solved_job(code, index % 6) : failed_job(code);
        runs++;
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
      end
      tb_lib::drain(20000);
      tb_sequencer_state::mode = READY_ALWAYS;
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("osd backpressure: %0d jobs timed out", tb_scoreboard_state::timeouts));
      check_counters("osd backpressure", runs, code.check_mask);
    endtask

    // an access to every new register in the first cycle after reset
    static task automatic test_first_cycle();
      tb_code code;
      tb_job job;
      tb_job first;
      logic [APB_ADDR_W-1:0] addresses[$];
      logic [31:0] osd_word;
      logic [31:0] limits_word;
      logic [31:0] value;
      int unsigned id;
      bit writes[$];
      bit refused;
      bit error;
      bit ok;
      string label;

      addresses = '{REG_CFG_OSD, REG_CFG_OSD_LIMITS, REG_CFG_OSD, REG_CFG_OSD_LIMITS, REG_STAT_OSD_RUNS,
                    REG_STAT_OSD_SOLVED, REG_STAT_OSD_ACCEPTS, REG_STAT_OSD_RUNS, REG_OSD_CONF_HIST_BASE};
      writes = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
      for (int index = 0; index < HIST_BINS; index++) begin
        addresses.push_back(APB_ADDR_W'(REG_OSD_CONF_HIST_BASE + 4 * index));
        writes.push_back(1'b0);
        addresses.push_back(APB_ADDR_W'(REG_OSD_COST_HIST_BASE + 4 * index));
        writes.push_back(1'b0);
      end

      code = small_osd_code(6);
      start(code);
      foreach (addresses[index]) begin
        // an OSD frame in flight, then reset
        job = solved_job(code, index % 6);
        tb_lib::expect_job(job);
        id = tb_stream::push(job.data[0], job.user[0], 1'b0, rand_range(0, 3));
        id = tb_stream::push(job.data[1], job.user[1], 1'b1, 0);
        tb_lib::cycles(rand_range(0, code.osd_job_cycles()));
        tb_reset::apply(rand_range(1, 5), rand_range(1, 8));
        tb_scoreboard_state::clear_received();
        first = solved_job(code, (index + 1) % 6);
        tb_stream::present(first.data[0], first.user[0], first.last[0]);

        osd_word = OSD_RESET;
        limits_word = OSD_LIMITS_RESET;
        refused = addresses[index] != REG_CFG_OSD && addresses[index] != REG_CFG_OSD_LIMITS;
        label = $sformatf("osd first cycle, %s %h", writes[index] ? "write" : "read", addresses[index]);
        if (writes[index]) begin
          if (addresses[index] == REG_CFG_OSD) osd_word = code.osd_word();
          if (addresses[index] == REG_CFG_OSD_LIMITS) limits_word = 32'h1ABC_0011;
          value = (addresses[index] == REG_CFG_OSD) ? osd_word : limits_word;
          tb_apb::write(addresses[index], refused ? 32'hFFFF_FFFF : value, error);
          if (error !== refused) tb_error($sformatf("%s: PSLVERR %0d, expected %0d", label, error, refused));
        end else begin
          tb_apb::read(addresses[index], value, error);
          if (error) tb_error({label, ": PSLVERR"});
          if (value !== ((addresses[index] == REG_CFG_OSD) ? OSD_RESET :
                         (addresses[index] == REG_CFG_OSD_LIMITS) ? OSD_LIMITS_RESET : 32'h0))
            tb_error($sformatf("%s: read %h after reset", label, value));
        end
        if (tb_tests_ports::last_setup_cycle != tb_tests_ports::reset_release_cycle)
          tb_error($sformatf("%s: setup phase %0d cycles after reset", label,
                             tb_tests_ports::last_setup_cycle - tb_tests_ports::reset_release_cycle));
        check_osd_reset_values(label, osd_word, limits_word);
        tb_stream::wait_accept(30, ok);
        if (ok) tb_error({label, ": a beat was taken before the first commit"});

        // the first commit takes what the first access wrote
        tb_lib::expect_job(first);
        fork
          begin
            tb_lib::program_code(code);
            if (addresses[index] != REG_CFG_OSD || !writes[index]) tb_lib::write_reg(REG_CFG_OSD, code.osd_word());
            tb_lib::commit(1'b0);
            tb_lib::set_enable(1'b1);
          end
          tb_stream::wait_accept(0, ok);
        join
        tb_lib::check_reg(REG_CFG_OSD_LIMITS, limits_word, '1);
        tb_lib::send_beats(first, 1, first.beats - 1, ok);
        tb_lib::drain(3000);
        tb_lib::write_reg(REG_CFG_OSD_LIMITS, OSD_LIMITS_RESET);
        check_counters(label, 1, code.check_mask);
        if (error_count != 0) break;
      end
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "osd_latency": test_latency();
        "osd_period": test_period();
        "osd_sliding_latency": test_sliding_latency();
        "osd_iteration": test_iteration();
        "osd_expiry": test_expiry();
        "osd_deadline_setting": test_deadline_setting();
        "osd_flush": test_flush();
        "osd_reset": test_reset();
        "osd_code_switch": test_code_switch();
        "osd_enable_change": test_enable_change();
        "osd_backpressure": test_backpressure();
        "osd_first_cycle": test_first_cycle();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
