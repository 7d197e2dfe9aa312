package tb_tests_flow_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_env_pkg::*;

  localparam int unsigned LATENCY_LIMIT = 448;
  localparam int unsigned JOB_PERIOD = 512;

  class tb_tests_flow;

    static function bit full_size_build();
      return MB_MAX >= 8 && NB_MAX >= 24 && Z_MAX >= 64 && SLOTS >= 12;
    endfunction

    // random traffic on the small code, with statistics checked at the end
    static task automatic test_smoke(input int unsigned jobs);
      tb_code code;
      tb_job job;
      bit ok;
      int unsigned tag;
      int unsigned previous_tag;
      int unsigned accepts;
      int unsigned converged;
      int unsigned eligible;
      int unsigned tag_gaps;
      int unsigned sent;
      logic [31:0] value;

      code = small_code(1);
      code.check_mask = 16'h00F0;
      code.threshold = 100;
      tb_lib::configure(code);
      tb_stream::gap_max = 4;
      tb_sequencer_state::mode = READY_RANDOM;
      tb_sequencer_state::ready_percent = 60;

      accepts = 0;
      converged = 0;
      eligible = 0;
      tag_gaps = 0;
      sent = 0;
      tag = rand_range(0, 255);
      for (int index = 0; index < jobs; index++) begin
        if (index == jobs / 2) begin
          tb_lib::drain(20000);
          code = small_code(2);
          code.check_mask = 16'h0F00;
          code.threshold = 127;
          tb_lib::program_code(code);
          tb_lib::commit(1'b0);
        end
        if (index == jobs / 3) tag += 7;
        job = tb_lib::random_job(code, tag);
        if (sent != 0 && (tag & 8'hFF) != ((previous_tag + 1) & 8'hFF)) tag_gaps++;
        previous_tag = tag;
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        sent++;
        if (job.expected[8]) accepts++;
        if (job.kind == JOB_ZERO) begin
          converged++;
          if ((job.outcome & code.check_mask[15:0]) == 0) eligible++;
        end
        tag = (tag + 1) & 8'hFF;
      end
      tb_lib::drain(50000);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_lib::cycles(20);
      tb_lib::check_stats(sent, accepts, converged, 0, 0, tag_gaps, CONF_FULL >> 3, eligible);

      // interrupts: commit done and tag gap are pending, nothing else
      tb_lib::read_reg(REG_IRQ_STATUS, value);
      if (value[4:0] != {1'b0, (tag_gaps != 0), 1'b0, 1'b0, 1'b1})
        tb_error($sformatf("irq: IRQ_STATUS %h after traffic", value));
      if (tb_probe::dut.irq) tb_error("irq: irq_o high with IRQ_ENABLE zero");
      tb_lib::write_reg(REG_IRQ_ENABLE, 32'h1F);
      tb_lib::cycles(3);
      if (!tb_probe::dut.irq) tb_error("irq: irq_o low with a pending enabled cause");
      tb_lib::write_reg(REG_IRQ_STATUS, 32'h1F);
      tb_lib::cycles(3);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'h1F);
      if (tb_probe::dut.irq) tb_error("irq: irq_o high after clearing every cause");

      // snapshot and clear in one write: the snapshot keeps the counts and the live counters restart
      tb_lib::write_reg(REG_CMD, 32'hC);
      tb_lib::check_reg(REG_STAT_BASE, 32'(sent), 32'hFFFF_FFFF);
      tb_lib::check_stats(0, 0, 0, 0, 0, 0, 0, 0);
    endtask

    // full-size code, jobs that never converge, one job every 512 cycles
    static task automatic test_latency(input int unsigned jobs);
      tb_code code;
      tb_job job;
      bit ok;
      longint unsigned start;
      int unsigned bound;

      if (!full_size_build()) begin
        tb_error("latency: needs the full-size build");
        return;
      end
      code = full_code(1);
      tb_lib::configure(code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_latency_state::clear();
      start = tb_aggregator_state::cycle;
      for (int index = 0; index < jobs; index++) begin
        job = tb_lib::new_job(code, index + 1, JOB_STUCK, 16'(rand32()));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        while (tb_aggregator_state::cycle < start + (index + 1) * JOB_PERIOD) @(tb_clock::tick);
      end
      tb_lib::drain(5000);
      bound = code.job_cycles();
      foreach (tb_latency_state::latency[index]) begin
        if (tb_latency_state::latency[index] > LATENCY_LIMIT)
          tb_error($sformatf("latency: job %0d took %0d cycles, limit %0d", index,
                             tb_latency_state::latency[index], LATENCY_LIMIT));
        if (tb_latency_state::latency[index] > bound)
          tb_error($sformatf("latency: job %0d took %0d cycles, above the job bound %0d", index,
                             tb_latency_state::latency[index], bound));
      end
      if (tb_latency_state::measured != jobs)
        tb_error($sformatf("latency: %0d of %0d jobs measured", tb_latency_state::measured, jobs));
      tb_info($sformatf("latency: worst %0d cycles over %0d jobs (limit %0d, job bound %0d)",
                        tb_latency_state::worst, tb_latency_state::measured, LATENCY_LIMIT, bound));
    endtask

    // eight rounds of one beat, one beat every 64 cycles, ingest overlapping decode
    static task automatic test_throughput(input int unsigned jobs);
      tb_code code;
      tb_job job;
      bit ok;
      longint unsigned start;

      if (!full_size_build()) begin
        tb_error("throughput: needs the full-size build");
        return;
      end
      code = full_code(8);
      tb_lib::configure(code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_throughput_state::clear();
      tb_latency_state::clear();
      tb_aggregator_state::clear_stats();
      start = tb_aggregator_state::cycle + 2;
      for (int index = 0; index < jobs; index++) begin
        job = tb_lib::new_job(code, index + 40, JOB_STUCK, 16'(rand32()));
        tb_lib::expect_job(job);
        for (int beat = 0; beat < 8; beat++) begin
          while (tb_aggregator_state::cycle < start + (index * 8 + beat) * 64) @(tb_clock::tick);
          tb_stream::present(job.data[beat], job.user[beat], job.last[beat]);
          tb_stream::wait_accept(0, ok);
        end
      end
      tb_lib::drain(5000);
      tb_throughput_state::report();
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("throughput: the aggregator stalled for %0d cycles (worst beat %0d)",
                           tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      if (tb_throughput_state::jobs != jobs || tb_throughput_state::decisions != jobs)
        tb_error("throughput: job or decision count wrong");
      if (tb_throughput_state::max_interval > JOB_PERIOD)
        tb_error($sformatf("throughput: jobs accepted %0d cycles apart", tb_throughput_state::max_interval));
      if (tb_latency_state::worst > LATENCY_LIMIT)
        tb_error($sformatf("throughput: worst latency %0d cycles", tb_latency_state::worst));
      tb_info($sformatf("throughput: worst latency %0d cycles", tb_latency_state::worst));
    endtask

    // decision stream stalled while syndromes keep arriving
    static task automatic test_backpressure();
      tb_code code;
      tb_job job;
      tb_job late;
      bit ok;
      int unsigned stalls_before;

      code = small_code(1);
      code.iter_cap = 8;
      code.deadline = code.job_cycles() + 4;
      tb_scoreboard_state::clear_received();
      tb_lib::configure(code);
      tb_sequencer_state::mode = READY_STALLED;
      tb_stream::gap_max = 0;
      tb_aggregator_state::clear_stats();

      // continuous arrivals for 2,500 stalled cycles
      fork
        begin
          for (int index = 0; index < 14; index++) begin
            job = tb_lib::new_job(code, index, (index % 3 == 1) ? JOB_ZERO : JOB_STUCK, 16'(rand32()));
            tb_lib::expect_job(job);
            tb_lib::send_job(job, 0, ok);
          end
        end
        begin
          tb_lib::cycles(2500);
          if (tb_scoreboard_state::received.size() != 0) tb_error("backpressure: a beat left while TREADY was low");
          stalls_before = tb_aggregator_state::stall_cycles;
          if (stalls_before < 1500)
            tb_error($sformatf("backpressure: aggregator stalled for only %0d cycles", stalls_before));
          tb_info($sformatf("backpressure: aggregator stalled %0d cycles", stalls_before));
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);

      // job A's token held, B waiting, C arriving as the stall ends
      tb_sequencer_state::mode = READY_STALLED;
      late = tb_lib::new_job(code, 26, JOB_STUCK, 16'(rand32()));
      fork
        begin
          for (int index = 0; index < 6; index++) begin
            job = tb_lib::new_job(code, 20 + index, JOB_STUCK, 16'(rand32()));
            tb_lib::expect_job(job);
            tb_lib::send_job(job, 0, ok);
          end
          tb_lib::expect_job(late);
          tb_lib::send_job(late, 0, ok);
        end
        begin
          tb_lib::cycles(2000);
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("backpressure: %0d jobs timed out", tb_scoreboard_state::timeouts));
    endtask

    // deadline at and around the bound of one job, then bursts that queue behind the core
    static task automatic test_deadline();
      tb_code code;
      tb_job job;
      bit ok;
      int unsigned bound;
      int unsigned deadline;
      int unsigned decided;
      int unsigned since_close;
      longint unsigned earliest_close;
      decision_beat_t beat;

      code = small_code(2);
      code.iter_cap = 8;
      bound = code.job_cycles();
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;

      // deadline around the bound of one job with an idle core
      for (int step = 0; step < 4; step++) begin
        code.deadline = bound - 2 + step;
        if (step == 0) tb_lib::configure(code);
        else begin
          tb_lib::program_code(code);
          tb_lib::commit(1'b0);
        end
        job = tb_lib::new_job(code, 60 + step, JOB_STUCK, 16'(rand32()));
        tb_lib::send_beats(job, 0, 1, ok);
        tb_stream::present(job.data[1], job.user[1], job.last[1]);
        // an idle core admits the last beat whatever the deadline, and a job whose
        // deadline is below its bound then decodes or times out
        if (code.deadline < bound) begin
          tb_expect::expect_either(job.expected, job.expected_mask, job.timeout_beat(), BEAT_ALL);
        end else begin
          tb_lib::expect_job(job);
        end
        tb_stream::wait_accept(8, ok);
        if (!ok) begin
          tb_error($sformatf("deadline: last beat held with deadline %0d and an idle core (job bound %0d)",
                             code.deadline, bound));
          tb_stream::wait_accept(0, ok);
        end
        tb_lib::drain(5000);
      end

      // sweep: every job yields one decision in order, decoded or timed out, in time
      decided = 0;
      for (int step = 0; step < 12; step++) begin
        deadline = bound + step * bound / 4 + rand_range(0, 3);
        code.deadline = deadline;
        code.iter_cap = 8;
        tb_lib::program_code(code);
        tb_lib::commit(1'b0);
        tb_latency_state::clear();
        tb_scoreboard_state::clear_received();
        for (int index = 0; index < 4; index++) begin
          job = tb_lib::new_job(code, 100 + step * 4 + index, (index == 1) ? JOB_ZERO : JOB_STUCK,
                                          16'(rand32()));
          tb_expect::expect_either(job.expected, job.expected_mask, job.timeout_beat(), BEAT_ALL);
          tb_lib::send_job(job, rand_range(0, 20), ok);
        end
        tb_lib::drain(5000);
        foreach (tb_latency_state::latency[index]) begin
          beat = tb_scoreboard_state::received[index];

          // the admission rule may hold a last beat in the input slice, but only while the job before it still
          // needs more than DEADLINE - J cycles, so the job closes no earlier than that
          since_close = tb_latency_state::latency[index];
          if (index > 0) begin
            earliest_close = tb_scoreboard_state::received_cycle[index-1] + bound;
            earliest_close -= (earliest_close > deadline + 4) ? deadline + 4 : earliest_close;
            if (tb_scoreboard_state::received_cycle[index] - since_close < earliest_close)
              since_close = int'(tb_scoreboard_state::received_cycle[index] - earliest_close);
          end
          if (beat.status == STATUS_DECODED && since_close > deadline + 4)
            tb_error($sformatf("deadline: job decoded %0d cycles after its last beat, deadline %0d",
                               since_close, deadline));
          if (beat.status == STATUS_TIMEOUT && since_close > deadline + 12)
            tb_error($sformatf("deadline: timeout decided %0d cycles after the last beat, deadline %0d",
                               since_close, deadline));
          if (beat.status == STATUS_DECODED) decided++;
        end
      end
      tb_info($sformatf("deadline: %0d decoded, %0d timed out", decided, tb_scoreboard_state::timeouts));

      // a deadline far below the job bound: the idle decoder admits every job, and each job that
      // cannot converge expires while it decodes and is decided as a timeout
      code.deadline = 24;
      code.iter_cap = 8;
      tb_lib::program_code(code);
      tb_lib::commit(1'b0);
      tb_latency_state::clear();
      tb_scoreboard_state::clear_received();
      for (int index = 0; index < 4; index++) begin
        job = tb_lib::new_job(code, 160 + index, JOB_STUCK, 16'(rand32()));
        tb_expect::expect_beat(job.timeout_beat(), BEAT_ALL);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(5000);
      end
      foreach (tb_latency_state::latency[index]) begin
        if (tb_latency_state::latency[index] > 24 + 12)
          tb_error($sformatf("deadline: timeout decided %0d cycles after the last beat, deadline 24",
                             tb_latency_state::latency[index]));
      end
    endtask

    // a round-0 beat with a new tag while both windows are taken
    static task automatic test_late_arrival();
      tb_code code;
      tb_job first;
      tb_job second;
      tb_job third;
      bit ok;

      code = small_code(1);
      tb_lib::configure(code);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;

      // decoding job, open job, then a new tag: the open job closes, the new beat waits for a window
      for (int round = 0; round < 3; round++) begin
        first = tb_lib::new_job(code, 10 * round + 1, JOB_STUCK, 16'(rand32()));
        second = tb_lib::new_job(code, 10 * round + 2, JOB_ZERO, 16'(rand32()));
        third = tb_lib::new_job(code, 10 * round + 3, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(first);
        tb_expect::expect_beat(second.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::expect_job(third);
        tb_lib::send_job(first, 0, ok);
        tb_lib::send_beats(second, 0, 1, ok);
        tb_lib::cycles(round * 20);
        tb_lib::send_job(third, 0, ok);
        tb_lib::drain(5000);
      end

      // both windows hold whole jobs
      for (int round = 0; round < 3; round++) begin
        first = tb_lib::new_job(code, 50 + 10 * round, JOB_STUCK, 16'(rand32()));
        second = tb_lib::new_job(code, 51 + 10 * round, JOB_STUCK, 16'(rand32()));
        third = tb_lib::new_job(code, 52 + 10 * round, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(first);
        tb_lib::expect_job(second);
        tb_lib::expect_job(third);
        tb_lib::send_job(first, 0, ok);
        tb_lib::send_job(second, 0, ok);
        tb_lib::send_job(third, round * 7, ok);
        tb_lib::drain(5000);
      end
    endtask

    static function logic [TUSER_W-1:0] user_word(input int unsigned tag, input int unsigned round,
                                                  input logic [15:0] outcome);
      return {outcome, 3'(round), 8'(tag)};
    endfunction

    // framing rules at two rounds of one beat, each fault followed by a good job
    static task automatic test_framing();
      tb_code code;
      tb_job job;
      tb_job good;
      bit ok;
      logic [15:0] outcome;

      code = small_code(2);
      tb_lib::configure(code);
      tb_sequencer_state::mode = READY_RANDOM;
      tb_sequencer_state::ready_percent = 80;
      tb_stream::gap_max = 2;

      // early TLAST: closed with its outcome
      outcome = 16'(rand32());
      job = tb_lib::new_job(code, 1, JOB_ZERO, outcome);
      tb_expect::expect_beat(job.frame_error_beat(outcome), BEAT_ALL);
      tb_stream::send(job.data[0], user_word(1, 0, outcome), 1'b1, 0, ok);

      // no TLAST on the last beat: closed without outcome, then discard up to the next TLAST
      job = tb_lib::new_job(code, 2, JOB_STUCK, 16'(rand32()));
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      tb_lib::send_beats(job, 0, 1, ok);
      tb_stream::send(job.data[1], job.user[1], 1'b0, 0, ok);
      tb_stream::send(job.data[1], job.user[1], 1'b1, 0, ok);
      good = tb_lib::new_job(code, 3, JOB_ZERO, 16'(rand32()));
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);

      // wrong round index on the last beat
      job = tb_lib::new_job(code, 4, JOB_ZERO, 16'(rand32()));
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      tb_lib::send_beats(job, 0, 1, ok);
      tb_stream::send(job.data[1], user_word(4, 2, job.outcome), 1'b1, 0, ok);
      good = tb_lib::new_job(code, 5, JOB_STUCK, 16'(rand32()));
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);

      // tag change within a job, then a round-0 beat with a new tag ends the discard
      job = tb_lib::new_job(code, 6, JOB_ZERO, 16'(rand32()));
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      tb_lib::send_beats(job, 0, 1, ok);
      tb_stream::send(job.data[1], user_word(99, 1, job.outcome), 1'b0, 0, ok);
      good = tb_lib::new_job(code, 7, JOB_ZERO, 16'(rand32()));
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);

      // a beat that cannot start a job is dropped, and so is the rest up to TLAST
      tb_stream::send(64'h0, user_word(8, 1, 16'h0), 1'b0, 0, ok);
      tb_stream::send(64'h0, user_word(8, 1, 16'h0), 1'b1, 0, ok);
      good = tb_lib::new_job(code, 8, JOB_STUCK, 16'(rand32()));
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);

      // in discard, a round-0 beat with the tag of the last started job is dropped too
      job = tb_lib::new_job(code, 9, JOB_ZERO, 16'(rand32()));
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      tb_lib::send_beats(job, 0, 1, ok);
      tb_stream::send(job.data[1], job.user[1], 1'b0, 0, ok);
      tb_lib::send_beats(job, 0, 2, ok);
      good = tb_lib::new_job(code, 10, JOB_ZERO, 16'(rand32()));
      tb_lib::expect_job(good);
      tb_lib::send_job(good, 0, ok);

      tb_lib::drain(10000);
      tb_lib::check_reg(REG_STATUS, 32'h0, 32'h8);
    endtask

    // With no job started since reset, a round-0 beat in discard starts a job whatever its tag. Tag 0 is
    // tried because it equals the reset value that a last-tag register would hold.
    static task automatic test_discard_first_tag();
      tb_code code;
      tb_job job;
      int unsigned tags[2] = '{0, 5};
      int unsigned dropped;
      int unsigned taken;
      int unsigned bound;
      longint unsigned dropped_cycle;
      bit ok;
      decision_beat_t beat;
      string label;

      code = small_code(1);
      code.mb = 1;
      code.beats_per_round = 1;
      code.iter_cap = 1;
      code.check_mask = 16'h00F0;
      bound = code.job_cycles();
      foreach (tags[index]) begin
        label = $sformatf("discard first tag %0d", tags[index]);
        tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        tb_sequencer_state::mode = READY_ALWAYS;
        tb_stream::gap_max = 0;
        tb_scoreboard_state::clear_received();
        tb_latency_state::clear();
        tb_lib::configure(code);

        // round-1 beat in cycle n moves ingest to discard, the whole job follows in cycle n + 1
        job = tb_lib::new_job(code, tags[index], JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(job);
        dropped = tb_stream::push(rand64(), user_word(tags[index], 1, 16'(rand32())), 1'b0, 0);
        taken = tb_stream::push(job.data[0], job.user[0], job.last[0], 0);
        tb_stream::wait_done(dropped, 100, ok);
        if (!ok) tb_error({label, ": round-1 beat not accepted"});
        dropped_cycle = tb_clock::cycle;
        tb_stream::wait_done(taken, 2, ok);
        if (!ok || tb_clock::cycle != dropped_cycle + 1)
          tb_error($sformatf("%s: job beat accepted %0d cycles after the round-1 beat, expected 1", label,
                             tb_clock::cycle - dropped_cycle));

        tb_lib::cycles(2 * bound);
        if (tb_expect::pending() != 0) begin
          tb_error($sformatf("%s: no decision %0d cycles after the job's beat (J(b) %0d)", label, 2 * bound, bound));
          tb_expect::clear();
        end
        if (tb_scoreboard_state::received.size() != 1)
          tb_error($sformatf("%s: %0d decision beats, expected 1", label, tb_scoreboard_state::received.size()));
        if (tb_scoreboard_state::received.size() != 0) begin
          beat = tb_scoreboard_state::received[0];
          if (beat.tag != TAG_W'(tags[index])) tb_error($sformatf("%s: decision of tag %0d", label, beat.tag));
          if (tb_latency_state::measured != 0 && tb_latency_state::latency[0] > bound)
            tb_error($sformatf("%s: decided %0d cycles after the job's beat, J(b) %0d", label,
                               tb_latency_state::latency[0], bound));
        end

        // no frame error, no timeout and, as the first job after reset, no tag gap
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h1, 32'h3F);
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h18);
        tb_info($sformatf("%s: %0d decision beats", label, tb_scoreboard_state::received.size()));
      end
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "smoke": test_smoke(40);
        "random_init": test_smoke(16);
        "latency": test_latency(6);
        "throughput": test_throughput(5);
        "backpressure": test_backpressure();
        "deadline": test_deadline();
        "late_arrival": test_late_arrival();
        "framing": test_framing();
        "discard_first_tag", "discard_first_tag_full": test_discard_first_tag();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
