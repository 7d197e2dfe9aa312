package tb_tests_timing_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_timing_pkg::*;
  import tb_env_pkg::*;

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;
  localparam int unsigned CONVERGED_BIN = CONF_FULL >> 3;

  class tb_tests_timing;

    // snapshot, then the six counters and the one bin that zero-syndrome jobs can reach
    static task automatic check_snapshot(input string label, input int unsigned decisions, input int unsigned accepts,
                                         input int unsigned converged, input int unsigned timeouts,
                                         input int unsigned bin_count);
      logic [31:0] value;
      int unsigned expected[STAT_COUNTERS];
      expected[0] = decisions;
      expected[1] = accepts;
      expected[2] = converged;
      expected[3] = 0;
      expected[4] = timeouts;
      expected[5] = 0;
      tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
      for (int index = 0; index < STAT_COUNTERS; index++) begin
        tb_lib::read_reg(APB_ADDR_W'(REG_STAT_BASE + index * 4), value);
        if (value !== expected[index])
          tb_error($sformatf("%s: counter %0d is %0d, expected %0d", label, index, value, expected[index]));
      end
      tb_lib::read_reg(APB_ADDR_W'(REG_HIST_BASE + CONVERGED_BIN * 4), value);
      if (value !== bin_count) tb_error($sformatf("%s: bin %0d is %0d, expected %0d", label, CONVERGED_BIN, value,
                                                  bin_count));
    endtask

    // every job followed at once by a queued job, so that the next job starts as soon as the first
    // one ends, by convergence, by the iteration cap or by a timeout
    static task automatic clear_in_flight(inout int unsigned tag);
      tb_file_job first;
      tb_file_job second;
      int unsigned bank;
      bit ok;
      bit error;
      logic [31:0] value;

      // bank B first, so that bank A stays active for the rest of the test
      for (int pass = 0; pass < 2; pass++) begin
        bank = (pass == 0) ? BANK_B : BANK_A;
        tb_timing::activate(bank, DEADLINE_MAX);
        for (int index = 0; index < tb_timing::jobs[bank].size(); index++) begin
          first = tb_timing::job(bank, index);
          for (int other = 0; other < tb_timing::jobs[bank].size(); other++) begin
            second = tb_timing::job(bank, other);
            tb_expect::expect_beat(first.expected_as(tag), BEAT_ALL);
            tb_expect::expect_beat(second.expected_as(tag + 1), BEAT_ALL);
            tb_timing::send(first, tag, 0, ok);
            tb_timing::send(second, tag + 1, 0, ok);
            tb_lib::drain(2000);
            tag += 2;
            if (error_count != 0) return;
          end
        end
      end

      // a job followed by one that a wrong round index closes as a frame error, which the core
      // returns without decoding
      for (int index = 0; index < tb_timing::jobs[BANK_A].size(); index++) begin
        logic [TUSER_W-1:0] user;
        first = tb_timing::job(BANK_A, index);
        tb_expect::expect_beat(first.expected_as(tag), BEAT_ALL);
        tb_expect::expect_beat(make_beat(tag + 1, 1'b0, 1'b0, STATUS_FRAME_ERROR, 0, 0, 0, 0), BEAT_ALL);
        tb_timing::send(first, tag, 0, ok);
        user = first.user[0];
        user[TAG_W-1:0] = TAG_W'(tag + 1);
        tb_stream::send(first.data[0], user, 1'b0, 0, ok);
        user[TAG_W+ROUND_W-1:TAG_W] = ROUND_W'(2);
        tb_stream::send(first.data[1], user, 1'b1, 0, ok);
        tb_lib::drain(2000);
        tag += 2;
      end

      // the first job stopped by its deadline at points through its decoding; the second job is
      // bound to a bank with the largest deadline, so that the admission rule lets it queue
      first = tb_timing::job(BANK_A, tb_timing::find(1'b0, 0, 1'b1));
      second = tb_timing::job(BANK_A, tb_timing::find(1'b1, 0, 1'b0));
      for (int unsigned deadline = 24; deadline < 64; deadline++) begin
        tb_timing::set_deadline(deadline);
        tb_expect::expect_either(first.expected_as(tag), BEAT_ALL, first.timeout_as(tag), BEAT_ALL);
        tb_expect::expect_beat(second.expected_as(tag + 1), BEAT_ALL);
        tb_timing::send(first, tag, 0, ok);
        tb_lib::write_reg(REG_CFG_DEADLINE, DEADLINE_MAX);
        tb_apb::write(REG_CMD, CMD_COMMIT, error);
        if (error) tb_error("clear in flight: commit refused");
        tb_lib::cycles(MB_MAX + 5);
        tb_timing::send(second, tag + 1, 0, ok);
        tb_lib::drain(2000);
        tb_lib::wait_commit(value);
        tag += 2;
      end
    endtask

    // deadline 0 expires the cycle after the job closes, while decisions fill the output FIFO
    static task automatic expiry_while_full(inout int unsigned tag);
      tb_file_job filler;
      tb_file_job job;
      bit ok;
      bit error;
      logic [31:0] value;

      filler = tb_timing::job(BANK_A, tb_timing::find(1'b1, 0, 1'b0));
      job = tb_timing::job(BANK_A, tb_timing::find(1'b0, 0, 1'b1));
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_lib::write_reg(REG_IRQ_STATUS, 32'h1F);
      tb_sequencer_state::mode = READY_STALLED;
      for (int index = 0; index < OUT_FIFO_DEPTH; index++) begin
        tb_expect::expect_beat(filler.expected_as(tag), BEAT_ALL);
        tb_timing::send(filler, tag, 0, ok);
        tag++;
      end
      tb_lib::cycles(800);
      tb_lib::write_reg(REG_CFG_DEADLINE, 32'h0);
      tb_apb::write(REG_CMD, CMD_COMMIT, error);
      if (error) tb_error("expiry while full: commit refused");
      tb_lib::cycles(MB_MAX + 8);
      tb_expect::expect_beat(job.timeout_as(tag), BEAT_ALL);
      tb_timing::send(job, tag, 0, ok);
      tag++;
      tb_lib::cycles(200);
      if (tb_probe::dut.m_axis_tvalid !== 1'b1) tb_error("expiry while full: no decision waiting on m_axis");
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'h10);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_lib::drain(2000);
      tb_lib::wait_commit(value);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h10, 32'h10);
      check_snapshot("expiry while full", OUT_FIFO_DEPTH + 1, (filler.expected[8] ? OUT_FIFO_DEPTH : 0),
                     OUT_FIFO_DEPTH, 1, OUT_FIFO_DEPTH);
      tb_timing::set_deadline(DEADLINE_MAX);
    endtask

    // a write completes at the second edge after it is queued and the clear acts one cycle later;
    // TREADY is raised for one cycle only, so that one held decision leaves in the cycle given
    // relative to the write's completion
    static task automatic clear_at(input int unsigned offset);
      bit error;
      longint unsigned queued;
      longint unsigned completed;
      int unsigned received_count;

      received_count = tb_scoreboard_state::received.size();
      queued = tb_clock::cycle;
      fork
        begin
          tb_apb::write(REG_CMD, CMD_CLEAR, error);
          completed = tb_clock::cycle;
        end
        begin
          repeat (offset) @(tb_clock::tick);
          tb_sequencer_state::mode = READY_ALWAYS;
          @(tb_clock::tick);
          tb_sequencer_state::mode = READY_STALLED;
        end
      join
      if (error) tb_error("clear: write refused");
      if (completed != queued + 2)
        tb_error($sformatf("clear: write completed %0d cycles after it was queued, not 2", completed - queued));
      tb_lib::cycles(4);
      if (tb_scoreboard_state::received.size() != received_count + 1)
        tb_error($sformatf("clear: %0d decisions left, expected 1",
                           tb_scoreboard_state::received.size() - received_count));
    endtask

    // a decision counts one cycle after it leaves: one counted in the clear cycle is lost, one
    // counted a cycle later is kept
    static task automatic clear_with_decision(inout int unsigned tag);
      tb_file_job filler;
      bit ok;
      int unsigned accepts;

      filler = tb_timing::job(BANK_A, tb_timing::find(1'b1, 0, 1'b0));
      accepts = filler.expected[8] ? 1 : 0;
      tb_sequencer_state::mode = READY_STALLED;
      for (int index = 0; index < 3; index++) begin
        tb_expect::expect_beat(filler.expected_as(tag), BEAT_ALL);
        tb_timing::send(filler, tag, 0, ok);
        tag++;
      end
      tb_lib::cycles(600);
      clear_at(0);
      check_snapshot("clear", 0, 0, 0, 0, 0);
      clear_at(1);
      check_snapshot("clear", 1, accepts, 1, 0, 1);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_lib::drain(2000);
      tb_lib::cycles(4);
      check_snapshot("clear", 2, 2 * accepts, 2, 0, 2);
    endtask

    static task automatic test_covers();
      int unsigned tag;

      tb_timing::load();
      if (error_count != 0) return;
      tb_timing::activate(BANK_A, DEADLINE_MAX);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tag = 0;
      clear_in_flight(tag);
      expiry_while_full(tag);
      clear_with_decision(tag);
    endtask

    // a commit switches banks MB_MAX + 4 cycles after its write completes; the first beat of a job,
    // accepted at the port one cycle before ingest takes it, lands one cycle before, in and after
    // that cycle, and the job binds to the bank active when ingest takes it
    static task automatic test_bank_switch();
      tb_file_job old_job;
      tb_file_job new_job;
      int chosen;
      int unsigned tag;
      bit ok;
      bit error;
      longint unsigned completed;
      longint unsigned target;
      longint unsigned accepted;
      logic [31:0] value;
      logic [63:0] expected;

      tb_timing::load();
      if (error_count != 0) return;
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      chosen = -1;
      for (int index = 0; index < tb_timing::jobs[BANK_A].size(); index++) begin
        if (chosen < 0 && tb_timing::jobs[BANK_A][index].expected != tb_timing::jobs[BANK_B][index].expected)
          chosen = index;
      end
      if (chosen < 0) begin
        tb_error("bank switch: no job that the two banks decide differently");
        return;
      end
      old_job = tb_timing::job(BANK_A, chosen);
      new_job = tb_timing::job(BANK_B, chosen);
      tag = 40;

      for (int offset = -1; offset <= 1; offset++) begin
        tb_timing::activate(BANK_A, DEADLINE_MAX);
        tb_timing::write_bank(BANK_B, DEADLINE_MAX);
        tb_lib::cycles(8);
        expected = (offset <= 0) ? old_job.expected_as(tag) : new_job.expected_as(tag);
        tb_expect::expect_beat(expected, BEAT_ALL);

        tb_apb::write(REG_CMD, CMD_COMMIT, error);
        completed = tb_clock::cycle;
        if (error) tb_error("bank switch: commit refused");
        target = longint'(completed) + longint'(MB_MAX) + 3 + longint'(offset);
        tb_timing::send_at(old_job, tag, 0, target, accepted);

        if (accepted != target)
          tb_error($sformatf("bank switch: first beat accepted at edge %0d, placed for edge %0d", accepted, target));
        for (int beat = 1; beat < old_job.beats; beat++) begin
          logic [TUSER_W-1:0] user;
          user = old_job.user[beat];
          user[TAG_W-1:0] = TAG_W'(tag);
          tb_stream::send(old_job.data[beat], user, old_job.last[beat], 0, ok);
        end
        tb_lib::drain(2000);
        tb_lib::wait_commit(value);
        tb_info($sformatf("bank switch: first beat taken %0d cycles from the switch, decision %s", offset,
                          (offset <= 0) ? "of the old bank expected" : "of the new bank expected"));
        tag++;
      end
    endtask

    // edge at the end of each cycle in which a decision left on m_axis
    static longint unsigned handshake_edges[$];

    // a command written at the tick after edge q completes at edge q + 2 and acts in the cycle that
    // ends at edge q + 3; the held decision is let out for one cycle so that the cycle after it
    // leaves, in which it counts, ends offset edges before the command's cycle
    static task automatic command_near_count(input logic [31:0] command, input int offset, input string label);
      bit error;
      longint unsigned base;
      longint unsigned queued;
      longint unsigned completed;
      longint unsigned left;
      int unsigned seen;

      seen = handshake_edges.size();
      @(tb_clock::tick);
      base = tb_clock::cycle;
      fork
        begin
          @(tb_clock::tick);
          queued = tb_clock::cycle;
          tb_apb::write(REG_CMD, command, error);
          completed = tb_clock::cycle;
        end
        begin
          repeat (1 - offset) @(tb_clock::tick);
          tb_sequencer_state::mode = READY_ALWAYS;
          @(tb_clock::tick);
          tb_sequencer_state::mode = READY_STALLED;
        end
      join
      tb_lib::cycles(4);
      if (error) tb_error({label, ": command refused"});
      if (completed != queued + 2)
        tb_error($sformatf("%s: write completed %0d cycles after it was queued, not 2", label, completed - queued));
      if (handshake_edges.size() != seen + 1) begin
        tb_error($sformatf("%s: %0d decisions left, expected 1", label, handshake_edges.size() - seen));
        return;
      end
      left = handshake_edges[seen];
      if (left + 1 + longint'(offset) != queued + 3)
        tb_error($sformatf("%s: decision left in the cycle ending at edge %0d, placed at %0d", label, left,
                           queued + 2 - longint'(offset)));
      tb_info($sformatf("%s: decision left in the cycle ending at edge %0d, counts at %0d, command acts at %0d",
                        label, left, left + 1, queued + 3));
    endtask

    // a snapshot or a clear acting one cycle before, in and one cycle after the cycle in which a
    // decision counts, that is, the cycle after it leaves on m_axis
    static task automatic test_stats_lag();
      tb_code code;
      tb_job job;
      bit ok;
      int unsigned live;
      int unsigned snapshot;
      string label;
      logic [31:0] commands[2];
      logic [31:0] value;
      logic [APB_ADDR_W-1:0] address;

      code = small_code(1);
      tb_lib::configure(code);
      tb_stream::gap_max = 0;
      tb_lib::write_reg(REG_CMD, CMD_CLEAR);
      tb_sequencer_state::mode = READY_STALLED;
      commands = '{CMD_SNAPSHOT, CMD_CLEAR};
      live = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          label = $sformatf("statistics lag, %s acting %0d cycles from the count cycle",
                            (kind == 0) ? "snapshot" : "clear", offset);
          job = tb_lib::new_job(code, 16 + 4 * kind + offset, JOB_ZERO, 16'h0);
          tb_lib::expect_job(job);
          tb_lib::send_job(job, 0, ok);
          tb_lib::cycles(200);
          if (tb_probe::dut.m_axis_tvalid !== 1'b1) tb_error({label, ": no decision held on m_axis"});
          command_near_count(commands[kind], offset, label);
          if (kind == 0) begin
            snapshot = live + ((offset > 0) ? 1 : 0);
            live++;
          end else begin
            live = (offset < 0) ? 1 : 0;
            tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
            snapshot = live;
          end
          for (int index = 0; index <= 3; index++) begin
            address = APB_ADDR_W'(REG_STAT_BASE + index * 4);
            if (index == 3) address = APB_ADDR_W'(REG_HIST_BASE + CONVERGED_BIN * 4);
            tb_lib::read_reg(address, value);
            if (value !== snapshot)
              tb_error($sformatf("%s: register %h reads %0d, expected %0d", label, address, value, snapshot));
          end
        end
      end
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_lib::drain(2000);
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "timing_covers": test_covers();
        "bank_switch": test_bank_switch();
        "stats_lag": test_stats_lag();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage

module tb_timing_monitor
  import tb_bus_pkg::*;
  import tb_tests_timing_pkg::tb_tests_timing;
();

  always @(posedge tb_top.clk) begin
    if (tb_top.probe.rst_n && tb_top.m_axis_tvalid && tb_top.m_axis_tready)
      tb_tests_timing::handshake_edges.push_back(tb_clock::cycle + 1);
  end

endmodule
