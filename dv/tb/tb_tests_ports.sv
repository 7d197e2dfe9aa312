package tb_tests_ports_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_env_pkg::*;

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] CMD_FLUSH = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;
  localparam logic [31:0] OSD_RESET = 32'h0004_0000 | (32'((K_MAX < 32) ? K_MAX : 32) << 8);
  localparam int unsigned TABLE_WAIT_MAX = 31;
  localparam int unsigned WAIT_ANY = 1000;
  localparam int unsigned RELEASE_MARGIN = 8;
  localparam int unsigned LLR_END = REG_CFG_LLR_BASE + 64 * NB_MAX;
  localparam int unsigned SUPPORT_END = REG_CFG_SUPPORT_BASE + 128 * NB_MAX;

  class tb_tests_ports;

    // the port checks run in every test, the logs of beats and TREADY in this file's tests only
    static bit check_ports = 1'b0;

    static longint unsigned cycle = 0;

    // apb monitor
    static int unsigned last_waits = 0;
    static longint unsigned last_setup_cycle = 0;
    static longint unsigned reset_release_cycle = 0;
    static longint unsigned commit_write_cycle = 0;

    // beats accepted at the port and TREADY of every cycle since the last clear
    static longint unsigned accept_cycles[$];
    static bit ready_trace[$];
    static longint unsigned trace_base = 0;

    // the OSD histograms answer as the registers below 0x100 do, misaligned accesses included
    static function bit in_osd_histograms(input logic [APB_ADDR_W-1:0] addr);
      return addr >= REG_OSD_CONF_HIST_BASE && addr < REG_OSD_COST_HIST_BASE + 4 * HIST_BINS;
    endfunction

    static function bit in_table(input logic [APB_ADDR_W-1:0] addr);
      if (addr[1:0] != 2'b00) return 1'b0;
      return (addr >= REG_CFG_LLR_BASE && addr < LLR_END) || (addr >= REG_CFG_SUPPORT_BASE && addr < SUPPORT_END)
             || (addr >= REG_CFG_LLR_DEM && addr < REG_CFG_LLR_DEM + 64)
             || (addr >= REG_CFG_SUPPORT_DEM && addr < REG_CFG_SUPPORT_DEM + 128);
    endfunction

    // wait states of an access, where a refused one waits as an accepted one below 0x100 and in the OSD
    // histograms, and takes none elsewhere
    static function void wait_range(input logic [APB_ADDR_W-1:0] addr, input bit write, input bit refused,
                                    output int unsigned low, output int unsigned high);
      if (in_table(addr) && !refused) begin
        low = 1;
        high = WAIT_ANY;
      end else begin
        low = (!write && (addr < REG_CFG_GEOMETRY || in_osd_histograms(addr))) ? 1 : 0;
        high = low;
      end
    endfunction

    // stimulus and logs

    static function void clear_log();
      accept_cycles.delete();
      ready_trace.delete();
      trace_base = cycle;
    endfunction

    static function logic ready_at(input longint unsigned at);
      if (at < trace_base || at - trace_base >= ready_trace.size()) return 1'bx;
      return ready_trace[at-trace_base];
    endfunction

    static function int unsigned push_beats(input tb_job job, input int unsigned first, input int unsigned count,
                                            input int unsigned gap);
      int unsigned id;
      for (int k = first; k < first + count; k++) id = tb_stream::push(job.data[k], job.user[k], job.last[k], gap);
      return id;
    endfunction

    static task automatic wait_beat(input int unsigned id, input int unsigned limit, input string label);
      bit ok;
      tb_stream::wait_done(id, limit, ok);
      if (!ok) tb_error($sformatf("%s: beat %0d not accepted within %0d cycles", label, id, limit));
    endtask

    // count beats accepted in consecutive cycles from the first, and optionally TREADY low from then up to now
    static task automatic check_run(input int unsigned count, input bit low_after, input string label);
      if (accept_cycles.size() != count) begin
        tb_error($sformatf("%s: %0d beats accepted, expected %0d", label, accept_cycles.size(), count));
        return;
      end
      for (int index = 1; index < count; index++) begin
        if (accept_cycles[index] != accept_cycles[0] + index)
          tb_error($sformatf("%s: beat %0d accepted %0d cycles after the first, expected %0d", label, index,
                             accept_cycles[index] - accept_cycles[0], index));
      end
      for (longint unsigned at = accept_cycles[count-1] + 1; low_after && at < cycle; at++) begin
        if (ready_at(at) !== 1'b0) begin
          tb_error($sformatf("%s: TREADY high %0d cycles after the last accepted beat", label,
                             at - accept_cycles[count-1]));
          break;
        end
      end
    endtask

    static task automatic wait_decisions(input int unsigned count, input int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (tb_scoreboard_state::received.size() < count && waited < limit) begin
        @(tb_clock::tick);
        waited++;
      end
    endtask

    static function longint unsigned decision_cycle(input int unsigned index);
      if (index >= tb_scoreboard_state::received_cycle.size()) return 0;
      return tb_scoreboard_state::received_cycle[index];
    endfunction

    static task automatic start(input tb_code code);
      if (!check_ports) clear_log();
      check_ports = 1'b1;
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_scoreboard_state::clear_received();
      tb_lib::configure(code);
    endtask

    static task automatic reset_block(input int unsigned hold);
      // called just after a rising edge, so a phase of 9 would land on the next edge
      tb_reset::apply(hold, rand_range(1, 8));
      tb_scoreboard_state::clear_received();
    endtask

    // three block-rows of one round, with rows 0 and 1 equal so that stuck jobs never converge
    static function tb_code three_row_code();
      tb_code code;
      code = small_code(1);
      code.mb = 3;
      code.beats_per_round = 3;
      for (int slot = 0; slot < 4; slot++) begin
        code.slot_valid[2][slot] = 1'b1;
        code.slot_col[2][slot] = slot;
        code.slot_shift[2][slot] = (slot + 2) % 4;
      end
      return code;
    endfunction

    // back-to-back beats, each accepted in the cycle after the one before while a window is free
    static task automatic test_burst();
      tb_code code;
      tb_job first;
      tb_job second;
      int unsigned id;
      int unsigned tag;

      code = three_row_code();
      start(code);
      tag = 1;
      for (int round = 0; round < 6; round++) begin
        first = tb_lib::new_job(code, tag, (round % 3 == 2) ? JOB_STUCK : JOB_ZERO, 16'(rand32()));
        second = tb_lib::new_job(code, tag + 1, (round % 2 == 1) ? JOB_STUCK : JOB_ZERO, 16'(rand32()));
        tag += 2;
        tb_lib::expect_job(first);
        tb_lib::expect_job(second);
        clear_log();
        id = push_beats(first, 0, first.beats, 0);
        id = push_beats(second, 0, second.beats, 0);
        wait_beat(id, 40, "burst");
        check_run(first.beats + second.beats, 1'b0, "burst");
        tb_lib::drain(5000);
      end
    endtask

    // TVALID low between beats, and no beat waits while the slice has room
    static task automatic test_toggle();
      tb_code code;
      tb_job job;
      int unsigned id;
      int unsigned gaps[8];
      int unsigned stalls;
      int unsigned total;

      code = three_row_code();
      start(code);
      for (int round = 0; round < 12; round++) begin
        job = tb_lib::random_job(code, 20 + round);
        tb_lib::expect_job(job);
        clear_log();
        stalls = tb_aggregator_state::stall_cycles;
        for (int k = 0; k < job.beats; k++) begin
          gaps[k] = (round < 4) ? 1 : rand_range(0, 3);
          id = tb_stream::push(job.data[k], job.user[k], job.last[k], gaps[k]);
        end
        wait_beat(id, 60, "toggle");
        if (tb_aggregator_state::stall_cycles != stalls)
          tb_error($sformatf("toggle: beats waited %0d cycles with the slice free",
                             tb_aggregator_state::stall_cycles - stalls));
        if (accept_cycles.size() != job.beats) begin
          tb_error($sformatf("toggle: %0d beats accepted, expected %0d", accept_cycles.size(), job.beats));
        end else begin
          for (int k = 1; k < job.beats; k++) begin
            if (accept_cycles[k] - accept_cycles[k-1] != gaps[k] + 1)
              tb_error($sformatf("toggle: beat %0d accepted %0d cycles after the one before, expected %0d", k,
                                 accept_cycles[k] - accept_cycles[k-1], gaps[k] + 1));
          end
        end
        if (round % 3 != 2) tb_lib::drain(5000);
      end
      tb_lib::drain(5000);
      total = tb_scoreboard_state::received.size();
      if (total != 12) tb_error($sformatf("toggle: %0d decisions, expected 12", total));
    endtask

    // once ingest stops taking beats exactly two more are accepted, TREADY stays low and nothing is lost
    static task automatic test_slice_full();
      tb_code code;
      tb_job first;
      tb_job second;
      tb_job third;
      tb_job fourth;
      int unsigned id;
      longint unsigned decided;

      code = small_code(1);
      start(code);

      // no job may start while enable is 0
      tb_lib::set_enable(1'b0);
      first = tb_lib::new_job(code, 1, JOB_ZERO, 16'(rand32()));
      second = tb_lib::new_job(code, 2, JOB_ZERO, 16'(rand32()));
      clear_log();
      id = push_beats(first, 0, first.beats, 0);
      id = push_beats(second, 0, second.beats, 0);
      tb_lib::cycles(80);
      check_run(2, 1'b1, "slice full, enable 0");
      tb_lib::expect_job(first);
      tb_lib::expect_job(second);
      tb_lib::set_enable(1'b1);
      wait_beat(id, 40, "slice full, enable 0");
      tb_lib::drain(5000);

      // one job decoding, one queued, the next job's first beat waiting for a window
      for (int round = 0; round < 3; round++) begin
        tb_scoreboard_state::clear_received();
        first = tb_lib::new_job(code, 10 * round + 10, JOB_STUCK, 16'(rand32()));
        second = tb_lib::new_job(code, 10 * round + 11, (round == 1) ? JOB_STUCK : JOB_ZERO, 16'(rand32()));
        third = tb_lib::new_job(code, 10 * round + 12, JOB_ZERO, 16'(rand32()));
        fourth = tb_lib::new_job(code, 10 * round + 13, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(first);
        tb_lib::expect_job(second);
        tb_lib::expect_job(third);
        tb_lib::expect_job(fourth);
        clear_log();
        id = push_beats(first, 0, 2, 0);
        id = push_beats(second, 0, 2, 0);
        id = push_beats(third, 0, 2, 0);
        id = push_beats(fourth, 0, 2, 0);
        tb_lib::cycles(40);
        check_run(6, 1'b1, "slice full, windows taken");
        wait_decisions(1, 2000);
        decided = decision_cycle(0);
        wait_beat(id, 2000, "slice full, windows taken");
        if (accept_cycles.size() > 6 && (accept_cycles[6] + 8 < decided || accept_cycles[6] > decided + 8))
          tb_error($sformatf("slice full: TREADY rose at %0d, the first decision left at %0d", accept_cycles[6],
                             decided));
        for (longint unsigned at = accept_cycles[5] + 1; accept_cycles.size() > 6 && at < accept_cycles[6]; at++) begin
          if (ready_at(at) !== 1'b0) begin
            tb_error("slice full: TREADY high before a window was free");
            break;
          end
        end
        tb_lib::drain(5000);
      end
    endtask

    // the admission rule holds a last beat in the slice while the decoder's backlog is too long
    static task automatic test_admission();
      tb_code code;
      tb_job jobs[8];
      int unsigned id;
      int unsigned slack;
      int unsigned accepted;
      longint unsigned decided;
      longint unsigned released;

      // a long job decoding, the next job's last beat waiting and the beat behind it filling the slice
      slack = 40;
      code = small_code(1);
      code.deadline = code.job_cycles() + slack;
      start(code);
      for (int round = 0; round < 3; round++) begin
        tb_scoreboard_state::clear_received();
        jobs[0] = tb_lib::new_job(code, 10 * round + 1, JOB_STUCK, 16'(rand32()));
        jobs[1] = tb_lib::new_job(code, 10 * round + 2, JOB_ZERO, 16'(rand32()));
        jobs[2] = tb_lib::new_job(code, 10 * round + 3, JOB_ZERO, 16'(rand32()));
        for (int index = 0; index < 3; index++) tb_lib::expect_job(jobs[index]);
        clear_log();
        for (int index = 0; index < 3; index++) id = push_beats(jobs[index], 0, 2, 0);
        tb_lib::cycles(30);
        check_run(5, 1'b1, "admission");
        wait_decisions(1, 2000);
        decided = decision_cycle(0);
        wait_beat(id, 2000, "admission");
        if (accept_cycles.size() == 6) begin
          // the last beat may not be taken while the running job needs more than the slack
          if (accept_cycles[5] + slack + 8 < decided)
            tb_error($sformatf("admission: last beat taken %0d cycles before the running job's decision, slack %0d",
                               decided - accept_cycles[5] + 1, slack));
          if (accept_cycles[5] > decided + 8)
            tb_error($sformatf("admission: last beat still held %0d cycles after the decoder went idle",
                               accept_cycles[5] - decided));
        end
        tb_lib::drain(5000);
      end
      if (tb_scoreboard_state::timeouts != 0) tb_error("admission: a job timed out");

      // after a long stall of the decision stream the gate holds the first job after the stall
      code.iter_cap = 8;
      code.deadline = code.job_cycles() + slack;
      tb_lib::program_code(code);
      tb_lib::commit(1'b0);
      tb_scoreboard_state::clear_received();
      tb_sequencer_state::mode = READY_STALLED;
      for (int index = 0; index < 8; index++) begin
        jobs[index] = tb_lib::new_job(code, 40 + index, JOB_STUCK, 16'(rand32()));
        tb_lib::expect_job(jobs[index]);
      end
      clear_log();
      for (int index = 0; index < 8; index++) id = push_beats(jobs[index], 0, 2, 0);
      tb_lib::cycles(2000);
      accepted = accept_cycles.size();
      tb_info($sformatf("admission: %0d beats accepted while the decision stream stalled", accepted));

      // four decisions in the output FIFO, the decoder's finished result in one window, a job in the other, then
      // two beats in the slice
      if (accepted != 14) tb_error($sformatf("admission: %0d beats accepted during the stall, expected 14", accepted));
      if (ready_at(cycle - 1) !== 1'b0) tb_error("admission: TREADY high after 2,000 stalled cycles");
      if (tb_scoreboard_state::received.size() != 0) tb_error("admission: a decision left during the stall");
      released = cycle;
      tb_sequencer_state::mode = READY_ALWAYS;
      wait_beat(id, 5000, "admission after the stall");
      tb_lib::drain(5000);
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("admission: %0d jobs timed out after the stall", tb_scoreboard_state::timeouts));

      // the sixth job decodes first after the stall, and the seventh job's last beat waits for it
      decided = decision_cycle(5);
      for (int index = 0; index < accept_cycles.size(); index++) begin
        if (accept_cycles[index] > released && index + 1 < accept_cycles.size()
            && accept_cycles[index+1] > accept_cycles[index] + 4) begin
          tb_info($sformatf("admission: acceptances after the stall at %0d and %0d, sixth decision at %0d",
                            accept_cycles[index] - released, accept_cycles[index+1] - released, decided - released));
          if (accept_cycles[index+1] + slack + 8 < decided)
            tb_error("admission: the gate opened early after the stall");
          break;
        end
      end
    endtask

    // the held last beat is taken once the running job's remaining bound leaves room for the new job
    static task automatic test_admission_release();
      tb_code code;
      tb_job jobs[3];
      int unsigned id;
      int unsigned slack;
      longint unsigned room;

      code = small_code(1);
      start(code);
      for (int round = 0; round < 3; round++) begin
        slack = 40 + 30 * round;
        code.deadline = code.job_cycles() + slack;
        tb_lib::program_code(code);
        tb_lib::commit(1'b0);
        tb_scoreboard_state::clear_received();
        jobs[0] = tb_lib::new_job(code, 10 * round + 1, JOB_STUCK, 16'(rand32()));
        jobs[1] = tb_lib::new_job(code, 10 * round + 2, JOB_ZERO, 16'(rand32()));
        jobs[2] = tb_lib::new_job(code, 10 * round + 3, JOB_ZERO, 16'(rand32()));
        for (int index = 0; index < 3; index++) tb_lib::expect_job(jobs[index]);
        clear_log();
        for (int index = 0; index < 3; index++) id = push_beats(jobs[index], 0, 2, 0);
        wait_beat(id, 2000, "admission release");

        // R is taken as the running job's J(b) less the cycles since its last beat was accepted. The second
        // job's last beat fits once R is down to the slack, and the sixth acceptance follows it out of the slice.
        if (accept_cycles.size() != 6) begin
          tb_error($sformatf("admission release: %0d beats accepted, expected 6", accept_cycles.size()));
        end else begin
          room = accept_cycles[1] + code.job_cycles() - slack;
          tb_info($sformatf("admission release: slack %0d, last beat taken %0d cycles after room", slack,
                            longint'(accept_cycles[5]) - longint'(room)));
          if (accept_cycles[5] > room + RELEASE_MARGIN)
            tb_error($sformatf("admission release: last beat taken %0d cycles after the running job left room",
                               accept_cycles[5] - room));
        end
        tb_lib::drain(5000);
      end
      if (tb_scoreboard_state::timeouts != 0) tb_error("admission release: a job timed out");
    endtask

    // rule a with both windows taken closes the open job, and the new first beat waits in the slice
    static task automatic test_rule_a();
      tb_code code;
      tb_job first;
      tb_job open;
      tb_job third;
      tb_job fourth;
      int unsigned id;
      longint unsigned decided;

      code = small_code(1);
      start(code);
      for (int round = 0; round < 3; round++) begin
        tb_scoreboard_state::clear_received();
        first = tb_lib::new_job(code, 10 * round + 1, JOB_STUCK, 16'(rand32()));
        open = tb_lib::new_job(code, 10 * round + 2, JOB_ZERO, 16'(rand32()));
        third = tb_lib::new_job(code, 10 * round + 3, (round == 2) ? JOB_STUCK : JOB_ZERO, 16'(rand32()));
        fourth = tb_lib::new_job(code, 10 * round + 4, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(first);
        tb_expect::expect_beat(open.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::expect_job(third);
        tb_lib::expect_job(fourth);
        clear_log();
        id = push_beats(first, 0, 2, 0);
        id = push_beats(open, 0, 1, 0);
        id = push_beats(third, 0, 2, 0);
        id = push_beats(fourth, 0, 2, 0);
        tb_lib::cycles(30);
        check_run(5, 1'b1, "rule a");
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h8);
        wait_decisions(1, 2000);
        decided = decision_cycle(0);
        wait_beat(id, 2000, "rule a");
        if (accept_cycles.size() > 5 && (accept_cycles[5] + 8 < decided || accept_cycles[5] > decided + 8))
          tb_error($sformatf("rule a: the waiting beat moved at %0d, the first decision left at %0d",
                             accept_cycles[5], decided));
        tb_lib::drain(5000);
      end
    endtask

    // flush while the admission rule holds a last beat, which is then dropped under the discard rule
    static task automatic test_flush_held();
      tb_code code;
      tb_job running;
      tb_job held;
      tb_job next;
      int unsigned id;
      int unsigned tag;
      logic [31:0] value;

      tag = 1;
      for (int rounds = 2; rounds >= 1; rounds--) begin
        code = small_code(rounds);
        code.deadline = code.job_cycles() + 4;
        if (rounds == 2) begin
          start(code);
          tb_lib::write_reg(REG_IRQ_ENABLE, 32'h0);
        end else begin
          tb_lib::program_code(code);
          tb_lib::commit(1'b0);
        end
        tb_lib::write_reg(REG_IRQ_STATUS, 32'h1F);
        running = tb_lib::new_job(code, tag, JOB_STUCK, 16'(rand32()));
        held = tb_lib::new_job(code, tag + 1, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(running);
        tb_expect::expect_beat(held.frame_error_beat(16'h0), BEAT_ALL);

        // the flush leaves ingest in discard, so the held beat is dropped even with round index 0
        clear_log();
        id = push_beats(running, 0, 2, 0);
        id = push_beats(held, 0, 2, 0);
        wait_beat(id, 20, "flush held");
        tb_lib::cycles(10);
        tb_lib::check_reg(REG_STATUS, 32'h8, 32'h8);
        tb_lib::write_reg(REG_CMD, CMD_FLUSH);
        tb_lib::read_reg(REG_STATUS, value);
        if (value[3]) tb_error($sformatf("flush held: STATUS %h right after the flush shows a job open", value));
        tb_lib::drain(3000);
        tb_lib::cycles(20);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h4, 32'hC);
        tb_lib::write_reg(REG_IRQ_STATUS, 32'h1F);

        // a good job after it, with the next tag
        next = tb_lib::new_job(code, tag + 2, JOB_ZERO, 16'(rand32()));
        tb_lib::expect_job(next);
        id = push_beats(next, 0, 2, 0);
        tb_lib::drain(3000);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, 32'hC);
        tag += 3;
      end
    endtask

    // reset with beats held in the slice, none of which yields a decision before or after the reset, held
    // for the given number of rising edges, the last of which releases it
    static task automatic test_reset_held(input int unsigned hold_min, input int unsigned hold_max);
      tb_code code;
      tb_job running;
      tb_job held;
      tb_job next;
      int unsigned id;
      logic [31:0] value;

      for (int round = 0; round < 4; round++) begin
        code = small_code(1);
        code.deadline = code.job_cycles() + 4;
        start(code);
        running = tb_lib::new_job(code, 10 * round + 1, JOB_STUCK, 16'(rand32()));
        held = tb_lib::new_job(code, 10 * round + 2, JOB_ZERO, 16'(rand32()));
        next = tb_lib::new_job(code, 10 * round + 3, JOB_ZERO, 16'(rand32()));
        clear_log();
        if (round % 2 == 0) begin
          // with enable 0 the first two beats wait in the slice
          tb_lib::set_enable(1'b0);
          id = push_beats(held, 0, 2, 0);
          id = push_beats(next, 0, 2, 0);
          tb_lib::cycles(20);
          check_run(2, 1'b1, "reset held");
        end else begin
          // the admission rule holds a last beat, and the beat behind it fills the slice
          id = push_beats(running, 0, 2, 0);
          id = push_beats(held, 0, 2, 0);
          id = push_beats(next, 0, 2, 0);
          tb_lib::cycles(20);
          check_run(5, 1'b1, "reset held");
        end
        tb_lib::cycles(rand_range(0, 20));
        reset_block(rand_range(hold_min, hold_max));
        clear_log();

        // unconfigured after reset, so the next beat waits and nothing leaves
        next = tb_lib::new_job(code, 10 * round + 4, JOB_ZERO, 16'(rand32()));
        id = push_beats(next, 0, 1, 0);
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h1F);
        tb_lib::cycles(100);
        if (accept_cycles.size() != 0) tb_error("reset held: a beat was accepted before the first commit");
        if (tb_scoreboard_state::received.size() != 0) tb_error("reset held: a decision left after the reset");
        code.deadline = 432;
        tb_lib::expect_job(next);
        start(code);
        id = push_beats(next, 1, 1, 0);
        tb_lib::drain(3000);
        tb_lib::cycles(300);
        if (tb_scoreboard_state::received.size() != 1)
          tb_error($sformatf("reset held: %0d decisions after the reset, expected 1",
                             tb_scoreboard_state::received.size()));
        tb_lib::write_reg(REG_CMD, CMD_SNAPSHOT);
        tb_lib::read_reg(REG_STAT_BASE, value);
        if (value != 1) tb_error($sformatf("reset held: %0d decisions counted after the reset, expected 1", value));
      end
    endtask

    // an APB access and a beat in the first cycle after reset
    static task automatic test_first_cycle(input int unsigned hold_min, input int unsigned hold_max);
      tb_code code;
      tb_job job;
      tb_job first;
      int unsigned id;
      bit error;
      bit ok;
      logic [31:0] value;

      code = small_code(1);
      start(code);
      for (int round = 0; round < 3; round++) begin
        job = tb_lib::new_job(code, 10 * round + 1, JOB_STUCK, 16'(rand32()));
        id = push_beats(job, 0, 2, rand_range(0, 3));
        tb_lib::cycles(rand_range(0, 40));
        reset_block(rand_range(hold_min, hold_max));
        first = tb_lib::new_job(code, 10 * round + 2, JOB_ZERO, 16'(rand32()));
        tb_stream::present(first.data[0], first.user[0], first.last[0]);
        case (round)
          0: begin
            tb_apb::read(REG_ID, value, error);
            if (error || value !== ID_VALUE)
              tb_error($sformatf("first cycle: ID read %h with PSLVERR %0d", value, error));
          end
          1: begin
            tb_apb::write(REG_IRQ_ENABLE, 32'h1B, error);
            if (error) tb_error("first cycle: IRQ_ENABLE write gave PSLVERR");
          end
          default: begin
            tb_apb::write(REG_CFG_DEADLINE, 32'd300, error);
            if (error) tb_error("first cycle: DEADLINE write gave PSLVERR");
          end
        endcase
        if (last_setup_cycle != reset_release_cycle)
          tb_error($sformatf("first cycle: setup phase %0d cycles after reset", last_setup_cycle - reset_release_cycle));
        if (ready_at(reset_release_cycle) !== 1'b0) tb_error("first cycle: TREADY high before any commit");
        if (round == 1) tb_lib::check_reg(REG_IRQ_ENABLE, 32'h1B, 32'h1F);
        if (round == 2) tb_lib::check_reg(REG_CFG_DEADLINE, 32'd300, 32'hFFF);

        // the beat waits until the first commit
        tb_stream::wait_accept(40, ok);
        if (ok) tb_error("first cycle: a beat was taken before the first commit");
        tb_lib::expect_job(first);
        fork
          tb_lib::configure(code);
          tb_stream::wait_accept(0, ok);
        join
        // the bank is active MB_MAX + 4 cycles after the commit write completes, and TREADY rises in the cycle after
        // STATUS.configured first reads 1, which is sampled at the next edge
        for (longint unsigned at = commit_write_cycle; at < cycle; at++) begin
          if (ready_at(at) === 1'b1) begin
            if (at != commit_write_cycle + MB_MAX + 6)
              tb_error($sformatf("first cycle: TREADY rose %0d cycles after the commit write completed, expected %0d",
                                 at - commit_write_cycle, MB_MAX + 6));
            break;
          end
        end
        id = push_beats(first, 1, 1, 0);
        tb_lib::drain(3000);
      end
    endtask

    // reads

    static task automatic read_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                                      input bit error_expected, input int unsigned low, input int unsigned high,
                                      input string label);
      logic [31:0] value;
      bit error;
      tb_apb::read(addr, value, error);
      if (error !== error_expected)
        tb_error($sformatf("%s: read %h gave PSLVERR %0d, expected %0d", label, addr, error, error_expected));
      if ((value & mask) !== (expected & mask))
        tb_error($sformatf("%s: read %h = %h, expected %h mask %h", label, addr, value, expected, mask));
      if (last_waits < low || last_waits > high)
        tb_error($sformatf("%s: read %h took %0d wait states, expected %0d to %0d", label, addr, last_waits, low, high));
    endtask

    static task automatic local_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                                     input string label);
      read_expect(addr, expected, mask, 1'b0, 1, 1, label);
    endtask

    static task automatic flop_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected, input logic [31:0] mask,
                                    input string label);
      read_expect(addr, expected, mask, 1'b0, 0, 0, label);
    endtask

    static task automatic write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, input bit error_expected,
                                       input int unsigned low, input int unsigned high, input string label);
      bit error;
      tb_apb::write(addr, data, error);
      if (error !== error_expected)
        tb_error($sformatf("%s: write %h = %h gave PSLVERR %0d, expected %0d", label, addr, data, error,
                           error_expected));
      if (last_waits < low || last_waits > high)
        tb_error($sformatf("%s: write %h took %0d wait states, expected %0d to %0d", label, addr, last_waits, low,
                           high));
    endtask

    static function logic [APB_ADDR_W-1:0] support_addr(input int unsigned column, input int unsigned logical,
                                                        input int unsigned half);
      return APB_ADDR_W'(REG_CFG_SUPPORT_BASE + column * 128 + logical * 8 + half * 4);
    endfunction

    // every register group, its wait states and the value a read right behind a command returns
    static task automatic test_apb_waits();
      tb_code code;
      tb_job job;
      int unsigned id;
      int unsigned table_waits_max;
      int unsigned idle_waits;
      logic [31:0] value;
      logic [31:0] words[4];

      clear_log();
      check_ports = 1'b1;
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;

      // reset values
      local_read(REG_ID, ID_VALUE, '1, "reset");
      local_read(REG_CTRL, 32'h0, '1, "reset");
      local_read(REG_CMD, 32'h0, '1, "reset");
      local_read(REG_STATUS, 32'h0, 32'h1F, "reset");
      local_read(REG_IRQ_STATUS, 32'h0, '1, "reset");
      local_read(REG_IRQ_ENABLE, 32'h0, '1, "reset");
      local_read(REG_COMMIT_ERROR, 32'h0, '1, "reset");
      for (int index = 0; index < STAT_COUNTERS; index++)
        local_read(APB_ADDR_W'(REG_STAT_BASE + 4 * index), 32'h0, '1, "reset");
      for (int index = 0; index < HIST_BINS; index++)
        local_read(APB_ADDR_W'(REG_HIST_BASE + 4 * index), 32'h0, '1, "reset");
      local_read(REG_STAT_OSD_RUNS, 32'h0, '1, "reset");
      local_read(REG_STAT_OSD_SOLVED, 32'h0, '1, "reset");
      local_read(REG_STAT_OSD_ACCEPTS, 32'h0, '1, "reset");
      for (int index = 0; index < HIST_BINS; index++) begin
        local_read(APB_ADDR_W'(REG_OSD_CONF_HIST_BASE + 4 * index), 32'h0, '1, "reset");
        local_read(APB_ADDR_W'(REG_OSD_COST_HIST_BASE + 4 * index), 32'h0, '1, "reset");
      end
      flop_read(REG_CFG_OSD, OSD_RESET, '1, "reset");
      flop_read(REG_CFG_OSD_LIMITS, 32'h1FFF_0000, '1, "reset");
      flop_read(REG_CFG_GEOMETRY, 32'h0, '1, "reset");
      flop_read(REG_CFG_DECODE, 32'h0000_200E, '1, "reset");
      flop_read(REG_CFG_THRESHOLD, 32'h0, '1, "reset");
      flop_read(REG_CFG_DEADLINE, 32'd432, '1, "reset");
      for (int index = 0; index < 16; index++)
        flop_read(APB_ADDR_W'(REG_CFG_OUTCOME_MAP + 4 * index), 32'h1 << index, '1, "reset");
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = 0; slot < 16; slot++) flop_read(tb_lib::slot_addr(row, slot), 32'h0, '1, "reset");
      end

      // writes take no wait state and read back
      write_expect(REG_CTRL, 32'h1, 1'b0, 0, 0, "write");
      local_read(REG_CTRL, 32'h1, '1, "write");
      write_expect(REG_IRQ_ENABLE, 32'h15, 1'b0, 0, 0, "write");
      local_read(REG_IRQ_ENABLE, 32'h15, '1, "write");
      write_expect(REG_CFG_THRESHOLD, 32'hA5A5_0033, 1'b0, 0, 0, "write");
      flop_read(REG_CFG_THRESHOLD, 32'hA5A5_0033, '1, "write");
      write_expect(REG_CFG_DEADLINE, 32'h0000_0ABC, 1'b0, 0, 0, "write");
      flop_read(REG_CFG_DEADLINE, 32'h0000_0ABC, '1, "write");
      write_expect(APB_ADDR_W'(REG_CFG_OUTCOME_MAP + 12), 32'h0000_F00D, 1'b0, 0, 0, "write");
      flop_read(APB_ADDR_W'(REG_CFG_OUTCOME_MAP + 12), 32'h0000_F00D, '1, "write");
      write_expect(APB_ADDR_W'(REG_CFG_OUTCOME_MAP + 12), 32'h0000_0008, 1'b0, 0, 0, "write");
      write_expect(tb_lib::slot_addr(0, 13), 32'h0001_0101, 1'b0, 0, 0, "write");
      flop_read(tb_lib::slot_addr(0, 13), 32'h0, '1, "write");
      write_expect(REG_CFG_OSD, 32'hFFFF_FFFF, 1'b0, 0, 0, "write");
      flop_read(REG_CFG_OSD, 32'h0007_3F03, '1, "write");
      write_expect(REG_CFG_OSD_LIMITS, 32'hFFFF_FFFF, 1'b0, 0, 0, "write");
      flop_read(REG_CFG_OSD_LIMITS, 32'h1FFF_007F, '1, "write");
      write_expect(REG_CFG_OSD, OSD_RESET, 1'b0, 0, 0, "write");
      write_expect(REG_CFG_OSD_LIMITS, 32'h1FFF_0000, 1'b0, 0, 0, "write");

      // a commit is busy right behind the command, then done
      code = small_code(1);
      code.iter_cap = 32;
      tb_lib::program_code(code);
      flop_read(REG_CFG_GEOMETRY, code.geometry_word(), '1, "program");
      flop_read(REG_CFG_DECODE, code.decode_word(), '1, "program");
      flop_read(tb_lib::slot_addr(1, 2), code.slot_word(1, 2), '1, "program");
      write_expect(REG_CMD, CMD_COMMIT, 1'b0, 0, 0, "commit");
      local_read(REG_STATUS, 32'h2, 32'h6, "read behind commit");
      tb_lib::wait_commit(value);
      local_read(REG_STATUS, 32'h5, 32'h1F, "after commit");
      local_read(REG_IRQ_STATUS, 32'h1, '1, "after commit");
      write_expect(REG_IRQ_STATUS, 32'h1, 1'b0, 0, 0, "clear");
      local_read(REG_IRQ_STATUS, 32'h0, '1, "read behind clear of IRQ_STATUS");

      // a refused commit is busy right behind it, and its rules follow
      write_expect(REG_CFG_GEOMETRY, 32'h0, 1'b0, 0, 0, "bad commit");
      write_expect(REG_CMD, CMD_COMMIT, 1'b0, 0, 0, "bad commit");
      local_read(REG_STATUS, 32'h6, 32'h6, "read behind a refused commit");
      tb_lib::wait_commit(value);
      local_read(REG_COMMIT_ERROR, 32'h3, 32'hFF, "bad commit");
      local_read(REG_IRQ_STATUS, 32'h2, '1, "bad commit");
      write_expect(REG_IRQ_STATUS, 32'h2, 1'b0, 0, 0, "bad commit");
      write_expect(REG_CFG_GEOMETRY, code.geometry_word(), 1'b0, 0, 0, "bad commit");

      // statistics right behind snapshot and clear
      for (int index = 0; index < 3; index++) begin
        job = tb_lib::new_job(code, index, JOB_ZERO, 16'h0);
        tb_lib::expect_job(job);
        id = push_beats(job, 0, 2, 0);
      end
      tb_lib::drain(5000);
      tb_lib::cycles(5);
      write_expect(REG_CMD, CMD_SNAPSHOT, 1'b0, 0, 0, "snapshot");
      local_read(REG_STAT_BASE, 32'd3, '1, "read behind snapshot");
      local_read(APB_ADDR_W'(REG_STAT_BASE + 4), 32'd3, '1, "snapshot");
      local_read(APB_ADDR_W'(REG_STAT_BASE + 8), 32'd3, '1, "snapshot");
      local_read(APB_ADDR_W'(REG_STAT_BASE + 12), 32'd0, '1, "snapshot");
      local_read(APB_ADDR_W'(REG_STAT_BASE + 16), 32'd0, '1, "snapshot");
      local_read(APB_ADDR_W'(REG_STAT_BASE + 20), 32'd0, '1, "snapshot");
      for (int index = 0; index < HIST_BINS; index++)
        local_read(APB_ADDR_W'(REG_HIST_BASE + 4 * index), (index == (CONF_FULL >> 3)) ? 32'd3 : 32'd0, '1,
                   "snapshot");
      write_expect(REG_CMD, CMD_CLEAR, 1'b0, 0, 0, "clear");
      local_read(REG_STAT_BASE, 32'd3, '1, "read behind clear");
      write_expect(REG_CMD, CMD_SNAPSHOT, 1'b0, 0, 0, "snapshot after clear");
      local_read(REG_STAT_BASE, 32'd0, '1, "read behind snapshot after clear");
      local_read(APB_ADDR_W'(REG_HIST_BASE + 4 * (CONF_FULL >> 3)), 32'd0, '1, "snapshot after clear");

      // no job open right behind a flush
      job = tb_lib::new_job(code, 3, JOB_ZERO, 16'h0);
      tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
      id = push_beats(job, 0, 1, 0);
      wait_beat(id, 20, "flush");
      tb_lib::cycles(4);
      local_read(REG_STATUS, 32'h8, 32'h8, "before flush");
      write_expect(REG_CMD, CMD_FLUSH, 1'b0, 0, 0, "flush");
      local_read(REG_STATUS, 32'h0, 32'h8, "read behind flush");
      tb_lib::drain(2000);

      // tables with the decoder idle
      for (int column = 0; column < code.nb; column++) begin
        words[0] = rand32();
        write_expect(tb_lib::llr_addr(column, 0), {4{8'(code.prior)}}, 1'b0, 1, TABLE_WAIT_MAX, "llr idle");
        read_expect(tb_lib::llr_addr(column, 0), {4{8'(code.prior)}}, '1, 1'b0, 1, TABLE_WAIT_MAX, "llr idle");
        write_expect(support_addr(column, 0, 0), words[0], 1'b0, 1, TABLE_WAIT_MAX, "support idle");
        read_expect(support_addr(column, 0, 0), words[0], lane_mask(Z_MAX), 1'b0, 1, TABLE_WAIT_MAX, "support idle");
      end
      idle_waits = last_waits;

      // tables, flop fields and local registers while decoding
      table_waits_max = 0;
      for (int index = 0; index < 6; index++) begin
        job = tb_lib::new_job(code, 4 + index, JOB_STUCK, 16'(rand32()));
        tb_lib::expect_job(job);
        id = push_beats(job, 0, 2, 0);
        while (tb_expect::pending() != 0) begin
          case (rand_range(0, 3))
            0: read_expect(tb_lib::llr_addr(index % code.nb, 0), {4{8'(code.prior)}}, '1, 1'b0, 1, TABLE_WAIT_MAX,
                           "llr decoding");
            1: read_expect(support_addr(index % code.nb, 0, 0), 32'h0, 32'h0, 1'b0, 1, TABLE_WAIT_MAX,
                           "support decoding");
            2: flop_read(REG_CFG_GEOMETRY, code.geometry_word(), '1, "flop field decoding");
            default: local_read(REG_STATUS, 32'h1, 32'h1, "status decoding");
          endcase
          if (last_waits > table_waits_max) table_waits_max = last_waits;
        end
      end
      tb_info($sformatf("apb waits: idle table read %0d wait states, %0d at most while decoding", idle_waits,
                        table_waits_max));
      if (table_waits_max <= idle_waits) tb_error("apb waits: no table read waited for the decoder");
    endtask

    // refused accesses and reads while a commit is busy
    static task automatic test_apb_errors();
      tb_code code;
      tb_job job;
      int unsigned id;
      int unsigned low;
      int unsigned high;
      logic [31:0] value;
      logic [APB_ADDR_W-1:0] unmapped[$];
      logic [APB_ADDR_W-1:0] misaligned[$];
      logic [APB_ADDR_W-1:0] read_only[$];

      code = small_code(1);
      start(code);
      unmapped = '{14'h01C, 14'h038, 14'h03C, 14'h080, 14'h0A4, 14'h0BC, 14'h110, 14'h128, 14'h13C, 14'h1E0, 14'h1FC,
                   14'h480, 14'h4FC, 14'hFFC,
                   APB_ADDR_W'(LLR_END), 14'h1FFC, APB_ADDR_W'(SUPPORT_END), 14'h3FFC};
      misaligned = '{14'h001, 14'h006, 14'h00F, 14'h012, 14'h043, 14'h08D, 14'h101, 14'h142, 14'h203, 14'h401, 14'h47E,
                     14'h1001, 14'h2002};
      read_only = '{REG_ID, REG_STATUS, REG_COMMIT_ERROR, REG_STAT_BASE, 14'h034, REG_HIST_BASE, 14'h07C,
                    REG_STAT_OSD_RUNS, REG_STAT_OSD_ACCEPTS, REG_OSD_CONF_HIST_BASE, 14'h47C, REG_STAT_ERASED,
                    REG_STAT_LIMIT_REJECTS, REG_ERASED_HIST_BASE, 14'h0FC};

      foreach (unmapped[index]) begin
        wait_range(unmapped[index], 1'b0, 1'b1, low, high);
        read_expect(unmapped[index], 32'h0, '1, 1'b1, low, high, "unmapped");
        wait_range(unmapped[index], 1'b1, 1'b1, low, high);
        write_expect(unmapped[index], 32'hFFFF_FFFF, 1'b1, low, high, "unmapped");
      end
      foreach (misaligned[index]) begin
        wait_range(misaligned[index], 1'b0, 1'b1, low, high);
        read_expect(misaligned[index], 32'h0, 32'h0, 1'b1, low, high, "misaligned");
        wait_range(misaligned[index], 1'b1, 1'b1, low, high);
        write_expect(misaligned[index], 32'h0000_0000, 1'b1, low, high, "misaligned");
      end
      foreach (read_only[index]) write_expect(read_only[index], 32'hFFFF_FFFF, 1'b1, 0, 0, "read-only");

      // refused writes changed nothing
      local_read(REG_ID, ID_VALUE, '1, "after refused writes");
      local_read(REG_COMMIT_ERROR, 32'h0, '1, "after refused writes");
      local_read(REG_IRQ_STATUS, 32'h1, '1, "after refused writes");
      local_read(REG_CTRL, 32'h1, '1, "after refused writes");
      flop_read(REG_CFG_GEOMETRY, code.geometry_word(), '1, "after refused writes");
      flop_read(REG_CFG_OUTCOME_MAP, 32'h1, '1, "after refused writes");
      flop_read(tb_lib::slot_addr(0, 0), code.slot_word(0, 0), '1, "after refused writes");
      read_expect(tb_lib::llr_addr(0, 0), {4{8'(code.prior)}}, '1, 1'b0, 1, TABLE_WAIT_MAX, "after refused writes");

      // one decision in the live counters, so that a refused clear or snapshot would show
      job = tb_lib::new_job(code, 0, JOB_ZERO, 16'h0);
      tb_lib::expect_job(job);
      id = push_beats(job, 0, 2, 0);
      tb_lib::drain(2000);

      // the access right behind a commit write already sees the commit busy
      write_expect(REG_CMD, CMD_COMMIT, 1'b0, 0, 0, "behind commit");
      write_expect(REG_CFG_DEADLINE, 32'd100, 1'b1, 0, 0, "behind commit");
      tb_lib::wait_commit(value);
      write_expect(REG_CMD, CMD_COMMIT, 1'b0, 0, 0, "behind commit");
      write_expect(REG_CMD, CMD_COMMIT | CMD_CLEAR, 1'b1, 0, 0, "behind commit");
      tb_lib::wait_commit(value);
      write_expect(REG_CMD, CMD_COMMIT, 1'b0, 0, 0, "behind commit");
      write_expect(tb_lib::llr_addr(2, 0), 32'h0, 1'b1, 0, 0, "behind commit");
      tb_lib::wait_commit(value);
      flop_read(REG_CFG_DEADLINE, 32'(code.deadline), '1, "behind commit");
      read_expect(tb_lib::llr_addr(2, 0), {4{8'(code.prior)}}, '1, 1'b0, 1, TABLE_WAIT_MAX, "behind commit");
      local_read(REG_COMMIT_ERROR, 32'h0, '1, "behind commit");
      write_expect(REG_CMD, CMD_SNAPSHOT, 1'b0, 0, 0, "refused clear");
      local_read(REG_STAT_BASE, 32'd1, '1, "refused clear");

      // a commit held busy by a job of the old bank
      job = tb_lib::new_job(code, 1, JOB_STUCK, 16'(rand32()));
      tb_lib::expect_job(job);
      id = push_beats(job, 0, 2, 0);
      wait_beat(id, 20, "busy");
      write_expect(REG_CMD, CMD_COMMIT, 1'b0, 0, 0, "busy");
      local_read(REG_STATUS, 32'h2, 32'h2, "busy");
      write_expect(REG_CFG_THRESHOLD, 32'h0000_0011, 1'b1, 0, 0, "busy");
      write_expect(tb_lib::slot_addr(0, 0), 32'h0, 1'b1, 0, 0, "busy");
      write_expect(tb_lib::llr_addr(0, 0), 32'h0, 1'b1, 0, 0, "busy");
      write_expect(REG_CMD, CMD_COMMIT | CMD_SNAPSHOT, 1'b1, 0, 0, "busy");
      flop_read(REG_CFG_THRESHOLD, code.threshold_word(), '1, "busy");
      flop_read(REG_CFG_DEADLINE, 32'(code.deadline), '1, "busy");
      read_expect(tb_lib::llr_addr(1, 0), {4{8'(code.prior)}}, '1, 1'b0, 1, TABLE_WAIT_MAX, "busy");
      write_expect(REG_IRQ_ENABLE, 32'h1, 1'b0, 0, 0, "busy");
      local_read(REG_IRQ_ENABLE, 32'h1, '1, "busy");
      local_read(REG_STATUS, 32'h2, 32'h2, "busy");
      tb_lib::drain(3000);
      tb_lib::wait_commit(value);
      local_read(REG_STAT_BASE, 32'd1, '1, "refused snapshot");
      write_expect(REG_CMD, CMD_SNAPSHOT, 1'b0, 0, 0, "refused snapshot");
      local_read(REG_STAT_BASE, 32'd2, '1, "refused snapshot");
      local_read(REG_COMMIT_ERROR, 32'h0, '1, "busy");
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "port_burst": test_burst();
        "port_toggle": test_toggle();
        "port_slice_full": test_slice_full();
        "port_admission": test_admission();
        "port_admission_release": test_admission_release();
        "port_rule_a": test_rule_a();
        "port_flush": test_flush_held();
        "port_reset": test_reset_held(2, 5);
        "port_reset_one_edge": test_reset_held(1, 1);
        "port_first_cycle": test_first_cycle(2, 5);
        "port_first_cycle_one_edge": test_first_cycle(1, 1);
        "apb_waits": test_apb_waits();
        "apb_errors": test_apb_errors();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage

module tb_ports_monitor
  import imb_pkg::*;
  import tb_pkg::*;
  import tb_tests_ports_pkg::tb_tests_ports;
();

  // apb monitor
  int unsigned apb_waits = 0;
  longint unsigned setup_cycle = 0;
  bit previous_reset_n = 1'b0;

  // until TREADY first rises after reset it may be low with an empty slice
  bit ready_seen = 1'b0;
  logic [2:0] occupancy = 3'b001;

  logic [AXIS_DATA_W+APB_DATA_W+6:0] edge_outputs;
  bit edge_reset_n = 1'b0;

  always @(posedge tb_top.clk) begin
    int unsigned low;
    int unsigned high;
    string kind;
    tb_tests_ports::cycle <= tb_tests_ports::cycle + 1;
    if (!tb_top.probe.rst_n) begin
      apb_waits = 0;
    end else begin
      if (!previous_reset_n) tb_tests_ports::reset_release_cycle = tb_tests_ports::cycle;
      if (tb_top.psel && !tb_top.penable) begin
        setup_cycle = tb_tests_ports::cycle;
        apb_waits = 0;
      end else if (tb_top.psel && tb_top.penable) begin
        if (tb_top.pready) begin
          tb_tests_ports::wait_range(tb_top.paddr, tb_top.pwrite, tb_top.pslverr, low, high);
          kind = tb_top.pwrite ? "write" : "read";
          if (apb_waits < low || apb_waits > high)
            tb_error($sformatf("port: %s %h took %0d wait states, expected %0d to %0d", kind, tb_top.paddr,
                               apb_waits, low, high));
          tb_tests_ports::last_waits = apb_waits;
          tb_tests_ports::last_setup_cycle = setup_cycle;
          if (tb_top.pwrite && tb_top.paddr == REG_CMD && tb_top.pwdata[0] && !tb_top.pslverr)
            tb_tests_ports::commit_write_cycle = tb_tests_ports::cycle;
          apb_waits = 0;
        end else begin
          apb_waits++;
        end
      end
    end
    previous_reset_n = tb_top.probe.rst_n;
  end

  // bit n of the occupancy is set when n beats may be held at the start of the cycle
  function automatic logic [2:0] next_occupancy(input logic [2:0] now, input bit accepted);
    logic [2:0] next;
    int unsigned count;
    next = '0;
    for (int held = 0; held < 3; held++) begin
      for (int taken = 0; taken < 2; taken++) begin
        count = held + int'(accepted) - taken;
        if (now[held] && taken <= held && count <= 2) next[count] = 1'b1;
      end
    end
    return next;
  endfunction

  always @(posedge tb_top.clk) begin
    logic [2:0] now;
    bit ready;
    bit accepted;
    ready = tb_top.s_axis_tready;
    accepted = tb_top.s_axis_tvalid && ready;
    if (!tb_top.probe.rst_n) begin
      occupancy = 3'b001;
      ready_seen = 1'b0;
    end else begin
      if (ready) now = occupancy & 3'b011;
      else if (ready_seen) now = occupancy & 3'b100;
      else now = occupancy;
      if (now == '0) begin
        tb_error($sformatf("port: TREADY %0d with %s beats in the slice", ready, ready ? "two" : "fewer than two"));
        now = ready ? 3'b011 : 3'b100;
      end
      occupancy = next_occupancy(now, accepted);
      if (ready) ready_seen = 1'b1;
    end
    if (tb_tests_ports::check_ports) begin
      if (accepted && tb_top.probe.rst_n) tb_tests_ports::accept_cycles.push_back(tb_tests_ports::cycle);
      tb_tests_ports::ready_trace.push_back(ready);
    end
  end

  // every output comes from a flop, so none may move between clock edges
  function automatic logic [AXIS_DATA_W+APB_DATA_W+6:0] outputs();
    return {tb_top.s_axis_tready, tb_top.pready, tb_top.pslverr, tb_top.prdata, tb_top.irq, tb_top.m_axis_tvalid,
            tb_top.m_axis_tdata, tb_top.m_axis_tlast};
  endfunction

  always @(posedge tb_top.clk) begin
    #1;
    edge_outputs = outputs();
    edge_reset_n = tb_top.probe.rst_n;
  end

  function automatic void check_outputs();
    if (edge_reset_n && tb_top.probe.rst_n && outputs() !== edge_outputs)
      tb_error($sformatf("port: an output changed between clock edges, %h then %h", edge_outputs, outputs()));
  endfunction

  // after the inputs move at the falling edge, and again just before the next rising edge
  always @(negedge tb_top.clk) begin
    #1;
    check_outputs();
    #3;
    check_outputs();
  end

endmodule
