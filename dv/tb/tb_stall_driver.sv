module tb_stall_driver
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_env_pkg::*;
();

  // stalls of the decision stream on top of the sequencer's random ready
  int unsigned stall_percent = 0;
  int unsigned long_max = 3000;
  int unsigned short_stalls = 0;
  int unsigned long_stalls = 0;
  longint unsigned stalled_cycles = 0;

  task automatic stall(input int unsigned length);
    tb_sequencer_state::mode = READY_STALLED;
    tb_clock::wait_cycles(length);
    stalled_cycles += length;
    if (tb_sequencer_state::mode == READY_STALLED) tb_sequencer_state::mode = READY_RANDOM;
  endtask

  // acts only while the sequencer is in random mode, so the end of a test runs unstalled
  initial begin
    if ($value$plusargs("STALLS=%d", stall_percent) && stall_percent != 0) begin
      void'($value$plusargs("STALL_MAX=%d", long_max));
      forever begin
        tb_clock::wait_cycles(rand_range(20, 400));
        if (tb_sequencer_state::mode == READY_RANDOM && rand_range(1, 100) <= stall_percent) begin
          if (rand_range(1, 8) == 1) begin
            long_stalls++;
            stall(rand_range(200, long_max));
          end else begin
            short_stalls++;
            stall(rand_range(1, 40));
          end
        end
      end
    end
  end

  final begin
    if (stall_percent != 0)
      tb_info($sformatf("decision stream stalls: %0d short, %0d long, %0d cycles", short_stalls, long_stalls,
                        stalled_cycles));
  end

endmodule
