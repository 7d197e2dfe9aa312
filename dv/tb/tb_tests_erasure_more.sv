package tb_tests_erasure_more_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_erasure_pkg::*;

  localparam logic [31:0] CMD_COMMIT = 32'h1;
  localparam logic [31:0] STATUS_DECODER_BUSY = 32'h10;

  class tb_tests_erasure_more;

    // bank A accepts one erased column, bank B (limit 0, other FB and prior) would reject it
    static task automatic test_commit_busy();
      tb_code bank_a;
      tb_code bank_b;
      tb_job job;
      logic [63:0] flags[$];
      logic [31:0] status;
      bit error;
      bit ok;

      bank_a = tb_tests_erasure::small_flag_code(2);
      bank_b = tb_tests_erasure::small_flag_code(1);
      bank_b.erasure_prior = 9;
      bank_b.erasure_limit = 0;
      tb_tests_erasure::start(bank_a);

      for (int pass = 0; pass < 3; pass++) begin
        tb_tests_erasure::load(bank_b);
        tb_tests_erasure::make_flags(bank_a, FLAGS_ONE, flags);
        job = tb_tests_erasure::flag_job(bank_a, FRAME_ZERO, 0, flags, 16'h0);
        if (!tb_tests_erasure::erased_bit(job.expected))
          tb_error($sformatf("erasure commit busy: job %0d has no erased column", pass));
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);

        // commit while the job of bank A is still in the decoder
        tb_apb::write(REG_CMD, CMD_COMMIT, error);
        if (error) tb_error("erasure commit busy: commit refused");
        tb_lib::read_reg(REG_STATUS, status);
        if ((status & STATUS_DECODER_BUSY) == 0)
          tb_error($sformatf("erasure commit busy: STATUS %h, the decoder was idle at the commit", status));
        tb_lib::wait_commit(status);
        tb_lib::drain(5000);

        tb_tests_erasure::make_flags(bank_b, FLAGS_ONE, flags);
        job = tb_tests_erasure::flag_job(bank_b, FRAME_ZERO, 0, flags, 16'h0);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        tb_lib::drain(5000);

        tb_tests_erasure::reload(bank_a);
      end
      tb_tests_erasure::check_counters("erasure commit busy", 0, bank_a.check_mask);
    endtask

    // a round-0 beat with a new tag in place of each flag beat closes the job by rule a
    static task automatic test_flag_rule_a();
      tb_code code;
      tb_job job;
      tb_job good;
      bit ok;

      code = tb_tests_erasure::small_flag_code(2);
      tb_tests_erasure::start(code);

      for (int beat = 1; beat < int'(code.beats()); beat++) begin
        if (beat % code.round_beats() < code.beats_per_round) continue;
        job = tb_tests_erasure::new_job(code, FRAME_STUCK, FLAGS_RANDOM);
        tb_expect::expect_beat(job.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::send_beats(job, 0, beat, ok);
        good = tb_tests_erasure::new_job(code, FRAME_ZERO, FLAGS_ONE);
        tb_lib::expect_job(good);
        tb_lib::send_job(good, 0, ok);
        tb_lib::drain(5000);
      end
      tb_tests_erasure::check_counters("erasure flag rule a", 0, code.check_mask);
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "erasure_more_commit_busy": test_commit_busy();
        "erasure_more_rule_a": test_flag_rule_a();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
