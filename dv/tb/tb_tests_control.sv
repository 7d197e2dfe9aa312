module tb_tests_control
  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
();

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] CMD_FLUSH = 32'h2;
  localparam logic [31:0] CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] CMD_CLEAR = 32'h8;

  task automatic status(output logic [31:0] value);
    tb_lib::read_reg(REG_STATUS, value);
  endtask

  // traffic, then reset at a random point, then an access and a beat in the first cycle after it
  task automatic test_reset(input int unsigned iterations);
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
      tb_top.u_sequencer.mode = READY_RANDOM;
      tb_top.u_sequencer.ready_percent = 70;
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
          tb_top.apply_reset(rand_range(2, 5), rand_range(1, 9));
          tb_stream::present(first.data[0], first.user[0], first.last[0]);
          tb_apb::read(REG_ID, value, error);
          if (error || value != ID_VALUE)
            tb_error($sformatf("reset: first access read ID %h with PSLVERR %0d", value, error));
        end
      join
      tb_stream::gap_max = 0;
      tb_top.u_sequencer.mode = READY_ALWAYS;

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
  task automatic test_flush();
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
      if (!tb_top.irq) tb_error("flush: irq_o low with a frame error pending");
      tb_lib::write_reg(REG_IRQ_STATUS, 32'h4);
      tb_lib::cycles(3);
      if (tb_top.irq) tb_error("flush: irq_o high after the frame error was cleared");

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
  task automatic test_disable_commit();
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

    // no new job while enable is 0; the beat may wait in the input slice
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
  task automatic test_commit_stall();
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
  task automatic test_resync();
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
  task automatic test_table_access();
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
    waits_before = tb_top.u_apb.wait_cycles;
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
                      tb_top.u_apb.wait_cycles - waits_before, tb_top.u_apb.max_wait));
    if (tb_top.u_apb.wait_cycles == waits_before) tb_error("table: no access waited for the datapath");
  endtask

  // the deadline gate keeps real expiries away from the ports, so the expired level of a window
  // is forced at the top level to reach the timeout path of the core and the decision unit; the
  // force ends at that window's token handshake, as the real level does
  int unsigned tokens_seen = 0;
  bit expiry_forced = 1'b0;
  int unsigned forced_window = 0;

`ifndef IMB_NETLIST
  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && tb_top.u_dut.core_decision_token_valid && tb_top.u_dut.decision_core_token_ready) begin
      tokens_seen++;
      if (expiry_forced && tb_top.u_dut.core_decision_token.window == forced_window) begin
        release tb_top.u_dut.decision_core_expired;
        expiry_forced = 1'b0;
      end
    end
  end

  task automatic expire_window(input int unsigned window);
    forced_window = window;
    expiry_forced = 1'b1;
    force tb_top.u_dut.decision_core_expired = WINDOWS'(1) << window;
  endtask
`else
  // a netlist has no internal level to force
  task automatic expire_window(input int unsigned window);
    tb_error("timeout: the expiry force needs the RTL");
  endtask
`endif

  task automatic test_timeout();
    tb_code code;
    tb_job job;
    tb_job queued;
    bit ok;
    int unsigned window;
    int unsigned jobs;
    int unsigned timeouts;
    longint unsigned expiry_cycle;
    longint unsigned decision_cycle;
    decision_beat_t beat;

    code = small_code(1);
    tb_lib::configure(code);
    tb_lib::write_reg(REG_IRQ_ENABLE, 32'h10);
    tb_top.u_scoreboard.clear_received();
    window = 0;
    jobs = 0;

    // expiry while decoding, swept across the end of the job
    for (int delay = 0; delay < code.job_cycles() + 8; delay += 3) begin
      job = tb_lib::new_job(code, jobs, JOB_STUCK, 16'(rand32()));
      tb_expect::expect_either(job.expected, job.expected_mask, job.timeout_beat(), BEAT_ALL);
      tb_lib::send_job(job, 0, ok);
      tb_lib::cycles(delay);
      expiry_cycle = tb_top.u_scoreboard.cycle;
      if (tokens_seen <= jobs) expire_window(window);
      tb_lib::drain(2000);
      if (expiry_forced) tb_error("timeout: no token for the expired window");
      decision_cycle = tb_top.u_scoreboard.received_cycle[jobs];
      beat = tb_top.u_scoreboard.received[jobs];
      if (beat.status == STATUS_TIMEOUT && decision_cycle > expiry_cycle + 16)
        tb_error($sformatf("timeout: decision %0d cycles after the expiry", decision_cycle - expiry_cycle));
      if (beat.status == STATUS_DECODED && decision_cycle > expiry_cycle + 8)
        tb_error($sformatf("timeout: job decoded %0d cycles after its window expired",
                           decision_cycle - expiry_cycle));
      window ^= 1;
      jobs++;
    end

    // expiry of a job waiting behind another
    for (int round = 0; round < 4; round++) begin
      job = tb_lib::new_job(code, jobs, JOB_STUCK, 16'(rand32()));
      queued = tb_lib::new_job(code, jobs + 1, (round % 2 == 0) ? JOB_ZERO : JOB_STUCK, 16'(rand32()));
      tb_lib::expect_job(job);
      tb_expect::expect_beat(queued.timeout_beat(), BEAT_ALL);
      tb_lib::send_job(job, 0, ok);
      tb_lib::send_job(queued, 0, ok);
      expire_window(window ^ 1);
      tb_lib::drain(2000);
      if (expiry_forced) tb_error("timeout: no token for the expired window");
      jobs += 2;
    end

    timeouts = tb_top.u_scoreboard.timeouts;
    tb_info($sformatf("timeout: %0d of %0d jobs timed out", timeouts, jobs));
    if (timeouts < 8) tb_error("timeout: too few expiries reached the decision stream");
    tb_lib::cycles(4);
    tb_lib::check_reg(REG_IRQ_STATUS, 32'h10, 32'h10);
    if (!tb_top.irq) tb_error("timeout: irq_o low with a timeout pending");
    tb_lib::check_stats(jobs, 0, 0, 0, timeouts, 0, CONF_FULL >> 3, 0);
  endtask

  task automatic run(input string name, output bit found);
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

endmodule
