package tb_tests_control_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_timing_pkg::*;
  import tb_env_pkg::*;

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] CMD_FLUSH = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;

  class tb_tests_control;

    static task automatic status(output logic [31:0] value);
      tb_lib::read_reg(REG_STATUS, value);
    endtask

    // traffic, then reset at a random point, then an access and a beat in the first cycle after it
    static task automatic test_reset(input int unsigned iterations);
      tb_code code;
      tb_job job;
      tb_job first;
      bit ok;
      bit error;
      bit reset_seen;
      logic [31:0] value;
      int unsigned tag;

      code = small_code(1);
      tb_lib::configure(code);
      tag = 0;
      for (int iteration = 0; iteration < iterations; iteration++) begin
        tb_sequencer_state::mode = READY_RANDOM;
        tb_sequencer_state::ready_percent = 70;
        tb_stream::gap_max = 3;
        first = tb_lib::new_job(code, 200 + iteration, JOB_ZERO, 16'(rand32()));
        reset_seen = 1'b0;
        fork
          begin
            do begin
              job = tb_lib::random_job(code, tag);
              tag++;
              tb_lib::expect_job(job);
              tb_lib::send_job(job, 0, ok);
            end while (ok);
          end
          begin
            // a flag, not the reset net, so a short reset inside one read still ends the loop
            while (!reset_seen) begin
              tb_apb::read(REG_STATUS, value, error);
              tb_apb::read(tb_lib::llr_addr(rand_range(0, code.nb - 1), 0), value, error);
            end
          end
          begin
            tb_lib::cycles(rand_range(20, 700));
            reset_seen = 1'b1;
            tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
            tb_stream::present(first.data[0], first.user[0], first.last[0]);
            tb_apb::read(REG_ID, value, error);
            if (error || value != ID_VALUE)
              tb_error($sformatf("reset: first access read ID %h with PSLVERR %0d", value, error));
          end
        join
        tb_stream::gap_max = 0;
        tb_sequencer_state::mode = READY_ALWAYS;

        // unconfigured after reset: the beat waits
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h1F);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'h1F);
        tb_stream::wait_accept(30, ok);
        if (ok) tb_error("reset: a beat was taken before the first commit");
        tb_lib::expect_job(first);
        fork
          tb_lib::configure(code);
          tb_stream::wait_accept(0, ok);
        join
        tb_lib::send_beats(first, 1, first.beats - 1, ok);
        tag = first.tag + 1;
        for (int index = 0; index < 5; index++) begin
          job = tb_lib::new_job(code, tag, JOB_ZERO, 16'(rand32()));
          tag++;
          tb_lib::expect_job(job);
          tb_lib::send_job(job, rand_range(0, 5), ok);
        end
        tb_lib::drain(5000);
        tb_lib::check_stats(6, 6, 6, 0, 0, 0, CONF_FULL >> 3, 6);
      end
    endtask

    // flush of a partial job, and a flush with nothing open
    static task automatic test_flush();
      tb_code code;
      tb_job job;
      bit ok;
      logic [31:0] value;

      code = small_code(1);
      tb_lib::configure(code);
      tb_lib::write_reg(REG_IRQ_ENABLE, 32'h4);
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          code = small_code(2);
          tb_lib::program_code(code);
          tb_lib::commit(1'b0);
        end
        job = tb_lib::new_job(code, 8 * round + 1, JOB_ZERO, 16'(rand32()));
        tb_lib::send_beats(job, 0, 1, ok);
        tb_lib::cycles(30);
        status(value);
        if (!value[3]) tb_error("flush: STATUS shows no open job");
        tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        tb_lib::drain(2000);
        tb_lib::cycles(3);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h4, 32'h4);
        if (!tb_probe::dut.irq) tb_error("flush: irq_o low with a frame error pending");
        tb_lib::write_reg(REG_IRQ_STATUS, 32'h4);
        tb_lib::cycles(3);
        if (tb_probe::dut.irq) tb_error("flush: irq_o high after the frame error was cleared");

        job = tb_lib::new_job(code, 8 * round + 2, JOB_STUCK, 16'(rand32()));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(2000);

        // nothing open: no decision, no frame error
        tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        tb_lib::cycles(300);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'h4);
        job = tb_lib::new_job(code, 8 * round + 3, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(2000);
      end
      tb_lib::check_stats(6, 2, 2, 2, 0, 1, CONF_FULL >> 3, 2);
    endtask

    // enable cleared in the middle of a job, then a commit that must wait for it
    static task automatic test_disable_commit();
      tb_code code;
      tb_job job;
      bit ok;
      bit error;
      logic [31:0] value;

      code = small_code(1);
      tb_lib::configure(code);
      job = tb_lib::new_job(code, 5, JOB_ZERO, 16'h0001);
      tb_lib::expect_job(job);
      tb_lib::send_beats(job, 0, 1, ok);
      tb_lib::set_enable(1'b0);
      code.check_mask = 16'hFFFF;
      tb_lib::write_reg(REG_CFG_THRESHOLD, code.threshold_word());
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error("disable: commit refused");
      tb_lib::cycles(200);
      status(value);
      if (!value[1]) tb_error("disable: commit finished with a job of the old bank undecided");

      // the open job still runs to its end
      tb_lib::send_beats(job, 1, job.beats - 1, ok);
      tb_lib::drain(2000);
      tb_lib::wait_commit(value);
      if (value[2] != 1'b0) tb_error("disable: active bank did not switch");
      tb_lib::check_reg(REG_COMMIT_ERROR, 32'h0, 32'hFF);

      // no new job while enable is 0, although the beat may wait in the input slice
      job = tb_lib::new_job(code, 6, JOB_ZERO, 16'h0001);
      tb_stream::present(job.data[0], job.user[0], job.last[0]);
      tb_lib::cycles(100);
      status(value);
      if (value[3]) tb_error("disable: a job started with enable 0");
      tb_lib::expect_job(job);
      fork
        tb_lib::set_enable(1'b1);
        tb_stream::wait_accept(0, ok);
      join
      tb_lib::send_beats(job, 1, job.beats - 1, ok);
      tb_lib::drain(2000);
    endtask

    // commit while the aggregator has stopped in the middle of a job
    static task automatic test_commit_stall();
      tb_code code;
      tb_job job;
      bit ok;
      bit error;
      logic [31:0] value;

      code = small_code(2);
      tb_lib::configure(code);
      tb_lib::write_reg(REG_IRQ_STATUS, 32'h1F);
      for (int round = 0; round < 2; round++) begin
        job = tb_lib::new_job(code, 30 + round, JOB_ZERO, 16'h0002);
        tb_lib::send_beats(job, 0, 1, ok);
        code.check_mask = (round == 0) ? 16'h0002 : 16'h0000;
        tb_lib::write_reg(REG_CFG_THRESHOLD, code.threshold_word());
        tb_apb::write(REG_CMD, CMD_COMMIT, error);
        if (error) tb_error("commit stall: commit refused");
        for (int poll = 0; poll < 10; poll++) begin
          tb_lib::cycles(100);
          status(value);
          if (!value[1]) tb_error("commit stall: commit finished while a job of the old bank was open");
        end
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'h1);
        if (round == 0) begin
          tb_lib::expect_job(job);
          tb_lib::send_beats(job, 1, job.beats - 1, ok);
        end else begin
          tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
          tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        end
        tb_lib::drain(2000);
        tb_lib::wait_commit(value);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h1, 32'h1);
        tb_lib::write_reg(REG_IRQ_STATUS, 32'h1);

        // the next job sees the new bank
        job = tb_lib::new_job(code, 40 + round, JOB_ZERO, 16'h0002);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(2000);
      end
    endtask

    // writes and a second commit while the commit drains and re-syncs the shadow bank
    static task automatic test_resync();
      tb_code code;
      tb_job job;
      bit ok;
      bit error;
      logic [31:0] value;
      logic [31:0] kept;
      bit second_taken;
      int unsigned refused;
      int unsigned copy_attempts;

      code = small_code(1);
      code.threshold = 0;
      code.check_mask = 16'h00FF;
      tb_lib::configure(code);
      code.threshold = 127;
      code.norm = 9;
      tb_lib::write_reg(REG_CFG_THRESHOLD, code.threshold_word());
      tb_lib::write_reg(REG_CFG_DECODE, code.decode_word());

      job = tb_lib::new_job(code, 70, JOB_STUCK, 16'(rand32()));
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error("resync: commit refused");

      // drain: configuration locked, control registers open
      tb_lib::write_expect(REG_CFG_THRESHOLD, 32'h0055_0011, 1'b1, error);
      tb_lib::write_expect(tb_lib::slot_addr(0, 0), 32'h0, 1'b1, error);
      tb_lib::write_expect(tb_lib::llr_addr(0, 0), 32'h8080_8080, 1'b1, error);
      tb_lib::write_expect(REG_CMD, CMD_COMMIT, 1'b1, error);
      tb_lib::write_expect(REG_CTRL, 32'h1, 1'b0, error);
      tb_lib::write_expect(REG_IRQ_ENABLE, 32'h0, 1'b0, error);
      status(value);
      if (!value[1]) tb_error("resync: commit not busy while a job of the old bank decodes");

      // copy: the decision has left, the shadow is being rewritten
      tb_lib::drain(2000);
      refused = 0;
      copy_attempts = 0;
      second_taken = 1'b0;
      kept = code.threshold_word();
      forever begin
        status(value);
        if (!value[1]) break;
        copy_attempts++;
        tb_apb::write(REG_CFG_THRESHOLD, 32'h0033_0000 | copy_attempts, error);
        if (!error) begin
          kept = 32'h0033_0000 | copy_attempts;
          status(value);
          if (value[1]) tb_error("resync: configuration write taken while the commit is busy");
          break;
        end
        tb_apb::write(REG_CMD, CMD_COMMIT | CMD_CLEAR, error);
        if (!error) begin
          tb_info("resync: second commit taken as the copy ended");
          second_taken = 1'b1;
          tb_lib::wait_commit(value);
          break;
        end
        refused++;
      end
      tb_info($sformatf("resync: %0d commits refused during the copy", refused));
      if (refused == 0) tb_error("resync: no access landed in the copy");

      // the clear bit of a refused command never acted
      if (!second_taken) begin
        tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
        tb_lib::check_reg(REG_STAT_BASE, 32'd1, 32'hFFFF_FFFF);
      end

      // shadow equals the active bank again
      tb_lib::check_reg(REG_CFG_THRESHOLD, kept, 32'hFFFF_007F);
      tb_lib::check_reg(REG_CFG_DECODE, code.decode_word(), 32'h001F_3F1F);
      tb_lib::check_reg(REG_CFG_GEOMETRY, code.geometry_word(), 32'h00FF_FFFF);
      tb_lib::check_reg(tb_lib::slot_addr(0, 0), code.slot_word(0, 0), 32'h0001_1F3F);
      tb_lib::check_reg(tb_lib::llr_addr(0, 0), {4{8'(code.prior)}}, 32'hFFFF_FFFF);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h1, 32'h1);

      // threshold 127 equals the full-scale confidence, which accepts
      job = tb_lib::new_job(code, 71, JOB_ZERO, 16'h0100);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(2000);
    endtask

    // table access while jobs decode: the datapath wins the RAM, APB waits and still gets its data
    static task automatic test_table_access();
      tb_code code;
      tb_job job;
      bit ok;
      bit error;
      logic [31:0] value;
      logic [31:0] written;
      int unsigned waits_before;

      code = small_code(1);
      code.iter_cap = 2;
      tb_lib::configure(code);
      waits_before = tb_apb_state::wait_cycles;
      for (int offset = 0; offset < 24; offset++) begin
        job = tb_lib::new_job(code, offset, JOB_STUCK, 16'(rand32()));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::cycles(offset % 12);
        if (offset < 12) begin
          tb_lib::check_reg(tb_lib::llr_addr(offset % code.nb, 0), {4{8'(code.prior)}}, '1);
        end else begin
          written = rand32();
          tb_lib::write_reg(APB_ADDR_W'(REG_CFG_SUPPORT_BASE + (offset % code.nb) * 128), written);
          tb_lib::read_reg(APB_ADDR_W'(REG_CFG_SUPPORT_BASE + (offset % code.nb) * 128), value);
          if ((value & lane_mask(code.z)) != (written & lane_mask(code.z)))
            tb_error($sformatf("table: support word read %h after writing %h", value, written));
        end
        tb_lib::drain(2000);
      end
      tb_info($sformatf("table: APB waited %0d cycles in all, %0d at most",
                        tb_apb_state::wait_cycles - waits_before, tb_apb_state::max_wait));
      if (tb_apb_state::wait_cycles == waits_before) tb_error("table: no access waited for the datapath");
    endtask

    // one job at one deadline with the decision stream open
    static task automatic expiry_run(input tb_file_job job, input int unsigned tag, input int unsigned deadline,
                                     output bit timed_out, output int unsigned latency);
      bit ok;
      int unsigned received_count;
      decision_beat_t beat;

      tb_timing::set_deadline(deadline);
      tb_latency_state::clear();
      received_count = tb_scoreboard_state::received.size();
      tb_expect::expect_either(job.expected_as(tag), BEAT_ALL, job.timeout_as(tag), BEAT_ALL);
      tb_timing::send(job, tag, 0, ok);
      tb_lib::drain(2000);
      timed_out = 1'b0;
      latency = 0;
      if (tb_scoreboard_state::received.size() != received_count + 1 || tb_latency_state::measured != 1) begin
        tb_error($sformatf("timeout: no single decision for tag %0d at deadline %0d", tag, deadline));
        return;
      end
      beat = tb_scoreboard_state::received[received_count];
      timed_out = (beat.status == STATUS_TIMEOUT);
      latency = tb_latency_state::latency[0];
    endtask

    // the output FIFO is filled by decisions of a bank with the largest deadline, then the job is
    // sent under a bank with the given deadline and the decision stream opens r cycles after its
    // last beat; returns 1 for a timeout
    static task automatic stalled_run(input tb_file_job job, input tb_file_job filler, input int unsigned tag,
                                      input int unsigned deadline, input int unsigned release_delay,
                                      input int unsigned settle, output bit timed_out);
      bit ok;
      bit error;
      int unsigned received_count;
      longint unsigned last_beat;
      logic [31:0] value;
      decision_beat_t beat;

      tb_timing::set_deadline(DEADLINE_MAX);
      tb_sequencer_state::mode = READY_STALLED;
      for (int index = 0; index < OUT_FIFO_DEPTH; index++) begin
        tb_expect::expect_beat(filler.expected_as(tag + index), BEAT_ALL);
        tb_timing::send(filler, tag + index, 0, ok);
      end
      tb_lib::cycles(settle);

      // the new bank is active MB_MAX + 4 cycles after the commit write
      tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
      tb_apb::write(REG_CMD, 32'h1, error);
      if (error) tb_error("timeout: commit refused");
      tb_lib::cycles(MB_MAX + 8);

      received_count = tb_scoreboard_state::received.size();
      tb_expect::expect_either(job.expected_as(tag + OUT_FIFO_DEPTH), BEAT_ALL, job.timeout_as(tag + OUT_FIFO_DEPTH),
                               BEAT_ALL);
      tb_timing::send(job, tag + OUT_FIFO_DEPTH, 0, ok);
      last_beat = tb_clock::cycle;
      tb_timing::wait_until(last_beat + release_delay);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_lib::drain(3000);
      tb_lib::wait_commit(value);
      timed_out = 1'b0;
      if (tb_scoreboard_state::received.size() != received_count + OUT_FIFO_DEPTH + 1) begin
        tb_error($sformatf("timeout: %0d decisions after a stalled run, expected %0d",
                           tb_scoreboard_state::received.size() - received_count, OUT_FIFO_DEPTH + 1));
        return;
      end
      beat = tb_scoreboard_state::received[received_count+OUT_FIFO_DEPTH];
      timed_out = (beat.status == STATUS_TIMEOUT);
    endtask

    // expiries placed by the deadline and by stalls of the decision stream, from before decoding
    // starts to after the token, on a zero-syndrome, a converging and a non-converging job
    static task automatic test_timeout();
      localparam int unsigned KINDS = 3;
      tb_file_job job;
      tb_file_job filler;
      int unsigned kind_index[KINDS];
      int unsigned reference[KINDS];
      int unsigned threshold[KINDS];
      bit outcome[int unsigned];
      int unsigned latency[int unsigned];
      int unsigned offset;
      int unsigned tag;
      int unsigned jobs;
      int unsigned timeouts_before;
      int unsigned timeouts;
      int unsigned settle;
      int first_normal;
      int stall_threshold;
      int stall_offset;
      int low;
      bit timed_out;
      bit found_threshold;
      int unsigned swept;

      tb_timing::load();
      if (error_count != 0) return;
      tb_timing::activate(BANK_A, DEADLINE_MAX);
      tb_lib::write_reg(REG_IRQ_ENABLE, 32'h10);
      tb_lib::write_reg(REG_IRQ_STATUS, 32'h1F);
      tb_lib::write_reg(REG_CMD, 32'h8);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      timeouts_before = tb_scoreboard_state::timeouts;
      kind_index[0] = tb_timing::find(1'b1, 0, 1'b0);
      kind_index[1] = tb_timing::find(1'b1, 1, 1'b1);
      kind_index[2] = tb_timing::find(1'b0, 0, 1'b1);
      tag = 0;
      jobs = 0;

      // deadline sweep with the decision stream open: timeouts below one deadline, normal results
      // from it on, and the same distance from that deadline to the latency for every job
      offset = 0;
      swept = 0;
      for (int kind = 0; kind < KINDS; kind++) begin
        job = tb_timing::job(BANK_A, kind_index[kind]);
        expiry_run(job, tag, DEADLINE_MAX, timed_out, reference[kind]);
        tag++;
        jobs++;
        if (timed_out) tb_error("timeout: job timed out at the largest deadline");
        outcome.delete();
        latency.delete();
        for (int unsigned deadline = 0; deadline <= reference[kind] + 2; deadline++) begin
          expiry_run(job, tag, deadline, timed_out, latency[deadline]);
          outcome[deadline] = timed_out;
          tag++;
          jobs++;
          if (error_count != 0) return;
        end
        first_normal = -1;
        for (int unsigned deadline = 0; deadline <= reference[kind] + 2; deadline++) begin
          if (!outcome[deadline] && first_normal < 0) first_normal = deadline;
          if (first_normal >= 0 && outcome[deadline])
            tb_error($sformatf("timeout: job %0d timed out at deadline %0d after a normal result at %0d",
                               kind_index[kind], deadline, first_normal));
        end
        if (first_normal <= 0) begin
          tb_error($sformatf("timeout: job %0d has no timeout below a normal result (first normal %0d)",
                             kind_index[kind], first_normal));
          continue;
        end
        threshold[kind] = first_normal;

        // a token of the expiry cycle leaves through a flop, and the job closed a cycle after its last beat
        if (reference[kind] < threshold[kind] + 3)
          tb_error($sformatf("timeout: normal result at deadline %0d with a latency of %0d", threshold[kind],
                             reference[kind]));
        if (kind == 0) offset = reference[kind] - threshold[kind];
        else if (reference[kind] - threshold[kind] != offset)
          tb_error($sformatf("timeout: job %0d expires at %0d cycles before its decision, job %0d at %0d",
                             kind_index[kind], reference[kind] - threshold[kind], kind_index[0], offset));
        for (int unsigned deadline = 0; deadline <= reference[kind] + 2; deadline++) begin
          if (!outcome[deadline] && latency[deadline] != reference[kind])
            tb_error($sformatf("timeout: normal result after %0d cycles at deadline %0d, %0d at the largest",
                               latency[deadline], deadline, reference[kind]));
          if (outcome[deadline] && latency[deadline] > offset + deadline + 8)
            tb_error($sformatf("timeout: decision %0d cycles after the last beat at deadline %0d, limit %0d",
                               latency[deadline], deadline, offset + deadline + 8));
        end
        tb_info($sformatf("timeout: job %0d, latency %0d, first normal result at deadline %0d",
                          kind_index[kind], reference[kind], threshold[kind]));
        swept++;
      end
      if (swept != KINDS) return;

      // the output FIFO full from before the job closes: deadline 0 expires while it is full, and
      // from then on the job's counter starts when the stream opens, so the deadline at which the
      // result turns normal falls by one for every cycle of stall
      filler = tb_timing::job(BANK_A, kind_index[0]);
      job = tb_timing::job(BANK_A, kind_index[2]);
      settle = OUT_FIFO_DEPTH * (reference[0] + 8);
      stall_offset = 0;
      found_threshold = 1'b0;
      for (int unsigned delay = 0; delay <= reference[2] + 8; delay += 12) begin
        outcome.delete();
        low = int'(threshold[2]) - int'(delay) - 4;
        if (low < 1) low = 1;
        stalled_run(job, filler, tag, 0, delay, settle, timed_out);
        if (!timed_out) tb_error("timeout: normal result at deadline 0 with the output FIFO full");
        tag += OUT_FIFO_DEPTH + 1;
        jobs += OUT_FIFO_DEPTH + 1;
        for (int deadline = low; deadline <= low + 8; deadline++) begin
          stalled_run(job, filler, tag, deadline, delay, settle, outcome[deadline]);
          tag += OUT_FIFO_DEPTH + 1;
          jobs += OUT_FIFO_DEPTH + 1;
          if (error_count != 0) return;
        end
        stall_threshold = -1;
        for (int deadline = low; deadline <= low + 8; deadline++) begin
          if (!outcome[deadline] && stall_threshold < 0) stall_threshold = deadline;
          if (stall_threshold >= 0 && outcome[deadline])
            tb_error($sformatf("timeout: stall %0d, timeout at deadline %0d after a normal result at %0d",
                               delay, deadline, stall_threshold));
        end
        if (stall_threshold > low) begin
          tb_info($sformatf("timeout: stall %0d, first normal result at deadline %0d", delay, stall_threshold));
          if (!found_threshold) stall_offset = stall_threshold + int'(delay) - int'(threshold[2]);
          else if (stall_threshold + int'(delay) - int'(threshold[2]) != stall_offset)
            tb_error($sformatf("timeout: stall %0d moved the first normal result by %0d cycles, not %0d",
                               delay, int'(threshold[2]) - stall_threshold, int'(delay) - stall_offset));
          found_threshold = 1'b1;
        end else if (stall_threshold < 0) begin
          tb_error($sformatf("timeout: stall %0d, no normal result up to deadline %0d", delay, low + 8));
        end else if (low > 1) begin
          tb_error($sformatf("timeout: stall %0d, normal result already at deadline %0d", delay, low));
        end
      end

      // an unstalled count starts two cycles after the last beat (input slice, close), a stalled one
      // three cycles after the release is requested (sequencer flop, pop, room), so a release delay
      // of r cycles costs r + 1 cycles of deadline
      if (!found_threshold) tb_error("timeout: no stall placed the expiry at the end of the job");
      if (stall_offset != -1)
        tb_error($sformatf("timeout: a stall of r cycles lowered the first normal deadline by r + %0d, not r + 1",
                           -stall_offset));

      // interrupt and statistics
      timeouts = tb_scoreboard_state::timeouts - timeouts_before;
      tb_info($sformatf("timeout: %0d of %0d jobs timed out", timeouts, jobs));
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h10, 32'h10);
      if (!tb_probe::dut.irq) tb_error("timeout: irq_o low with a timeout pending");
      tb_lib::write_reg(REG_CMD, 32'h4);
      tb_lib::check_reg(REG_STAT_BASE, 32'(jobs), '1);
      tb_lib::check_reg(APB_ADDR_W'(REG_STAT_BASE + 12), 32'h0, '1);
      tb_lib::check_reg(APB_ADDR_W'(REG_STAT_BASE + 16), 32'(timeouts), '1);
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "reset": test_reset(5);
        "flush": test_flush();
        "disable_commit": test_disable_commit();
        "commit_stall": test_commit_stall();
        "resync": test_resync();
        "table_access": test_table_access();
        "timeout": test_timeout();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
