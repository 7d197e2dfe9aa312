package tb_env_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;

  // the block's reset, and the ports that tests read, as tb_top connects them
  class tb_probe;
    static virtual tb_probe_if dut;
  endclass

  class tb_reset;
    static event asserted;

    // asserted at any point of a cycle, released just after a rising edge; the bus models drive
    // at the falling edge, so an access or beat queued on return lands in the first cycle after reset
    static task automatic apply(input int unsigned hold, input int unsigned phase);
      if (phase != 0) #(phase);
      tb_probe::dut.rst_n = 1'b0;
      tb_clock::reset_n = 1'b0;
      tb_expect::clear();
      -> asserted;
      repeat (hold) @(tb_clock::rise);
      tb_expect::clear();
      tb_probe::dut.rst_n <= 1'b1;
      tb_clock::reset_n = 1'b1;
    endtask
  endclass

  // monitor state

  class tb_sequencer_state;
    static ready_mode_e mode = READY_ALWAYS;
    static int unsigned ready_percent = 50;
  endclass

  class tb_scoreboard_state;
    static logic [63:0] received[$];
    static longint unsigned received_cycle[$];
    static int unsigned matched = 0;
    static int unsigned mismatched = 0;
    static int unsigned timeouts = 0;
    static int unsigned frame_errors = 0;

    static function void clear_received();
      received.delete();
      received_cycle.delete();
    endfunction
  endclass

  // pairs each accepted TLAST beat with the next new decision beat, so it is only
  // meaningful when every job of the test ends with TLAST
  class tb_latency_state;
    static longint unsigned close_cycle[$];
    static int unsigned latency[$];
    static int unsigned worst = 0;
    static int unsigned measured = 0;

    static function void clear();
      close_cycle.delete();
      latency.delete();
      worst = 0;
      measured = 0;
    endfunction
  endclass

  class tb_throughput_state;
    static int unsigned stall_cycles = 0;
    static int unsigned beats = 0;
    static int unsigned jobs = 0;
    static int unsigned decisions = 0;
    static int unsigned min_interval = 0;
    static int unsigned max_interval = 0;

    static function void clear();
      stall_cycles = 0;
      beats = 0;
      jobs = 0;
      decisions = 0;
      min_interval = 0;
      max_interval = 0;
    endfunction

    static function void report();
      tb_info($sformatf("throughput: %0d jobs, %0d beats, %0d decisions, %0d stall cycles, job interval %0d..%0d",
                        jobs, beats, decisions, stall_cycles, min_interval, max_interval));
    endfunction
  endclass

  class tb_aggregator_state;
    static longint unsigned cycle = 0;
    static int unsigned beats_accepted = 0;
    static int unsigned stall_cycles = 0;
    static int unsigned max_beat_stall = 0;

    static function void clear_stats();
      beats_accepted = 0;
      stall_cycles = 0;
      max_beat_stall = 0;
    endfunction
  endclass

  class tb_apb_state;
    static int unsigned wait_cycles = 0;
    static int unsigned max_wait = 0;
  endclass

endpackage
