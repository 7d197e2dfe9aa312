package tb_tests_cover_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_sliding_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_osd_pkg::tb_tests_osd;

  localparam logic [31:0] CMD_CLEAR = 32'h8;
  localparam logic [31:0] IRQ_ALL = 32'h3F;
  localparam int unsigned COUNT_DECISIONS = 0;
  localparam int unsigned COUNT_FRAME_ERRORS = 3;
  localparam int unsigned COUNT_TIMEOUTS = 4;
  localparam int unsigned MIDDLE_MAX = 40;

  class tb_tests_cover;

    static int unsigned tag = 0;
    static int unsigned carry_beat_hits = 0;

    static function tb_attempt next_attempt(input tb_sliding_code code, input attempt_kind_e kind,
                                            input int unsigned middle_windows);
      tb_attempt attempt;
      attempt = tb_slide::new_attempt(code, tag, kind, middle_windows, 16'(rand32()));
      tag = (tag + 1) & 8'hFF;
      return attempt;
    endfunction

    // wait until a beat presented now is accepted at least distance cycles after the edge at since
    static task automatic wait_distance(input longint unsigned since, input int unsigned distance);
      while (tb_clock::cycle + 1 < since + distance) @(tb_clock::tick);
    endtask

    // Window-ending beats keep the arrival rule (T(b) apart), so no window waits for the carry of the
    // one before. The first new beat of each later window is accepted offset cycles after the beat
    // that ended the window before, with the offset taken from the front of offsets and moved to
    // its back, and the other new beats follow without gaps.
    static task automatic send_offsets(input tb_attempt attempt, input int unsigned spacing, inout int unsigned offsets[$],
                                       inout longint unsigned last_end);
      bit first_new;
      bit ok;
      int unsigned offset;
      first_new = 1'b0;
      for (int k = 0; k < int'(attempt.beats); k++) begin
        if (attempt.ends_window(k)) begin
          if (last_end != 0) wait_distance(last_end, spacing);
        end else if (first_new) begin
          offset = offsets.pop_front();
          offsets.push_back(offset);
          wait_distance(last_end, offset);
        end
        tb_stream::present(attempt.data[k], attempt.user[k], attempt.last[k]);
        tb_stream::wait_accept(0, ok);
        first_new = 1'b0;
        if (attempt.ends_window(k)) begin
          last_end = tb_clock::cycle;
          first_new = 1'b1;
        end
      end
    endtask

    // One zero-syndrome middle window, then a final window with detector rows 1 and 2 both equal to a
    // nonzero word. Block-rows 0 and 1 of the small code are equal and row 0 of the final window is
    // the middle window's carry, which is zero, so the final window can never converge. If the carry
    // and the row-1 beat met on one row, rows 0 and 1 would agree and the window could converge.
    static function tb_attempt split_attempt(input tb_sliding_code code);
      tb_attempt attempt;
      logic [63:0] active;
      logic [63:0] detector;
      attempt = next_attempt(code, ATTEMPT_ZERO, 1);
      active = lane_mask(code.z);
      detector = '0;
      while (detector == '0) detector = rand64() & active;
      for (int k = attempt.window_end(0) + 1; k < int'(attempt.beats); k++)
        attempt.data[k] = detector | (rand64() & ~active);
      attempt.expected = make_beat(attempt.tag, 1'b0, 1'b0, STATUS_DECODED, code.iter_cap, 0, 0, 0);
      attempt.expected_mask = decision_mask(1'b1);
      return attempt;
    endfunction

    // BPR 1, W 3, C 2: the carry of a middle window writes block-row 0 of the next window's buffer
    // while ingest fills its block-rows 1 and 2, of which only row 1 can be taken before the carry
    // ends, so its beat is swept over every offset below T(b) for each kind of middle window
    static task automatic test_carry_beat();
      tb_sliding_code code;
      tb_attempt attempt;
      string kinds[4] = '{"zero-syndrome", "random", "random", "split"};
      int unsigned caps[4] = '{8, 8, 1, 8};
      int unsigned offsets[$];
      int unsigned spacing;
      int unsigned windows;
      int unsigned attempts;
      int unsigned middle;
      int unsigned swept;
      int unsigned hits_before;
      int unsigned kind_hits[4];
      longint unsigned last_end;

      windows = 0;
      attempts = 0;
      last_end = 0;
      foreach (kinds[pass]) begin
        code = sliding_small_code(2, caps[pass]);
        spacing = code.window_cycles();
        if (pass == 0) begin
          tb_sequencer_state::mode = READY_ALWAYS;
          tb_stream::gap_max = 0;
          tb_scoreboard_state::clear_received();
          tb_slide::configure(code);
          tb_lib::write_reg(REG_IRQ_STATUS, IRQ_ALL);
          tb_lib::write_reg(REG_CMD, CMD_CLEAR);
        end else begin
          tb_lib::drain(5000);
          tb_slide::load(code);
          tb_lib::commit(1'b0);
          last_end = 0;
        end
        offsets.delete();
        for (int offset = 1; offset + 1 < int'(spacing); offset++) offsets.push_back(offset);
        hits_before = carry_beat_hits;
        swept = 0;
        while (swept < offsets.size()) begin
          case (pass)
            0: attempt = next_attempt(code, ATTEMPT_ZERO, rand_range(MIDDLE_MAX / 2, MIDDLE_MAX));
            1, 2: attempt = next_attempt(code, ATTEMPT_RANDOM, rand_range(MIDDLE_MAX / 2, MIDDLE_MAX));
            default: attempt = split_attempt(code);
          endcase
          middle = attempt.windows - 1;
          if (pass != 3)
            tb_info($sformatf("sliding carry beat, C %0d, cap %0d, T(b) %0d, %0d windows, %s", code.commit_rounds,
                              code.iter_cap, spacing, attempt.windows, kinds[pass]));
          tb_slide::expect_attempt(attempt);
          send_offsets(attempt, spacing, offsets, last_end);
          windows += attempt.windows;
          attempts++;
          swept += middle;
        end
        kind_hits[pass] = carry_beat_hits - hits_before;
        tb_info($sformatf("sliding carry beat, %s middle windows at cap %0d: %0d carry writes beside a beat",
                          kinds[pass], code.iter_cap, kind_hits[pass]));
      end

      tb_lib::drain(5000);
      tb_lib::cycles(8);
      tb_slide::check_window_counters("sliding carry beat", windows, 0);
      tb_slide::check_counter("sliding carry beat", COUNT_DECISIONS, attempts);
      tb_slide::check_counter("sliding carry beat", COUNT_FRAME_ERRORS, 0);
      tb_slide::check_counter("sliding carry beat", COUNT_TIMEOUTS, 0);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, IRQ_OVERRUN | IRQ_FRAME_ERROR);
      if (tb_scoreboard_state::received.size() != attempts)
        tb_error($sformatf("sliding carry beat: %0d decisions, expected %0d", tb_scoreboard_state::received.size(),
                           attempts));
      if (carry_beat_hits == 0) tb_error("sliding carry beat: no carry write in a cycle with a beat into its buffer");
      if (kind_hits[3] == 0) tb_error("sliding carry beat: no carry write beside the row-1 beat of a split final window");
      tb_info($sformatf("sliding carry beat: %0d attempts, %0d windows, %0d carry writes beside a beat", attempts,
                        windows, carry_beat_hits));
    endtask

    // Full-size cut of osd_expiry, which takes about 500 s at full size in Verilator with coverage.
    // The first deadline with a normal result is found by bisection, and one deadline below it is
    // tried in the middle of each stage of the OSD schedule, about 40% of the cycles of the sweep.
    static task automatic expiry_stages(input tb_code code, input bit solvable_first);
      tb_job first;
      tb_job second;
      int unsigned reference;
      int unsigned latency;
      int unsigned runs;
      int unsigned bottom;
      int unsigned low;
      int unsigned high;
      int unsigned middle;
      int unsigned deadline;
      int offset;
      int offsets[string];
      int first_offsets[string];
      int last_offsets[string];
      bit timed_out;
      string stage;
      string label;

      label = $sformatf("osd expiry stages, K %0d", code.osd_k);
      tb_tests_osd::start(code);
      first = solvable_first ? tb_tests_osd::solved_job(code, 2) : tb_tests_osd::failed_job(code);
      tb_tests_osd::single_run(first, reference, timed_out);
      runs = 1;
      if (timed_out) tb_error({label, ": timeout at the largest deadline"});
      low = (reference > code.osd_cycles() + 24) ? reference - code.osd_cycles() - 24 : 0;
      high = reference;
      bottom = low;

      // bisection, the deadline at low timing out and the one at high not
      for (int unsigned probe = 0; probe < 2 || high - low > 1; probe++) begin
        middle = (probe == 0) ? low : (low + high) / 2;
        first = solvable_first ? tb_tests_osd::solved_job(code, 2 + middle % 3) : tb_tests_osd::failed_job(code);
        second = tb_tests_osd::solved_job(code, middle % 2);
        tb_tests_osd::expiry_pair(first, second, middle, timed_out, latency);
        runs += timed_out ? 1 : 2;
        if (error_count != 0) return;
        if (probe == 0) begin
          if (!timed_out) begin
            tb_error($sformatf("%s: no timeout at deadline %0d, %0d cycles below the latency", label, low,
                               reference - low));
            return;
          end
        end else if (timed_out) begin
          low = middle;
        end else begin
          if (latency != reference)
            tb_error($sformatf("%s: normal result after %0d cycles at deadline %0d, %0d at the largest", label,
                               latency, middle, reference));
          high = middle;
        end
      end

      // the middle deadline of each stage, offset 0 being the cycle OSD starts
      for (offset = int'(bottom) - int'(high) + int'(code.osd_cycles()); offset < int'(code.osd_cycles()); offset++) begin
        stage = tb_tests_osd::stage_name(code, offset);
        if (!first_offsets.exists(stage)) first_offsets[stage] = offset;
        last_offsets[stage] = offset;
      end
      foreach (first_offsets[name]) offsets[name] = (first_offsets[name] + last_offsets[name]) / 2;
      foreach (offsets[name]) begin
        deadline = high - code.osd_cycles() + offsets[name];
        first = solvable_first ? tb_tests_osd::solved_job(code, 2 + deadline % 3) : tb_tests_osd::failed_job(code);
        second = tb_tests_osd::solved_job(code, deadline % 2);
        tb_tests_osd::expiry_pair(first, second, deadline, timed_out, latency);
        runs += timed_out ? 1 : 2;
        if (!timed_out)
          tb_error($sformatf("%s: normal result at deadline %0d in the %s, below the first normal deadline %0d", label,
                             deadline, name, high));
        else if (latency > reference - high + deadline + 8)
          tb_error($sformatf("%s: timeout in the %s (OSD cycle %0d) decided %0d cycles after the last beat, limit %0d",
                             label, name, offsets[name], latency, reference - high + deadline + 8));
        tb_info($sformatf("%s: deadline %0d, OSD cycle %0d, %s", label, deadline, offsets[name], name));
        if (error_count != 0) return;
      end
      tb_info($sformatf("%s: latency %0d, first normal result at deadline %0d, O(b) %0d", label, reference, high,
                        code.osd_cycles()));
      tb_tests_osd::check_counters(label, runs, code.check_mask);
    endtask

    static task automatic test_expiry_stages();
      tb_code code;
      code = tb_tests_osd::small_osd_code(6);
      expiry_stages(code, 1'b1);
      if (error_count != 0) return;
      code = tb_tests_osd::small_osd_code(1);
      code.osd_order = 0;
      expiry_stages(code, 1'b0);
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "sliding_carry_beat": test_carry_beat();
        // the reduced-build OSD abort tests, registered once more for the full-size build
        "osd_flush_full": tb_tests_osd::run("osd_flush", found);
        "osd_reset_full": tb_tests_osd::run("osd_reset", found);
        "osd_expiry_full": test_expiry_stages();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage

module tb_cover_monitor
  import tb_tests_cover_pkg::tb_tests_cover;
();

  // carry write and ingest beat into the same window buffer, as the ingest checker covers it; the
  // checker's inputs are read in the active region of the edge, so they hold their values before it.
  // A gate-level netlist has no checker bound, so the count stays zero there.
`ifndef IMB_NETLIST
  always @(posedge tb_top.clk) begin
    if (tb_top.probe.rst_n && tb_top.u_dut.u_ingest.u_ingest_sva.core_ingest_carry_i.valid
        && tb_top.u_dut.u_ingest.u_ingest_sva.take_beat
        && (tb_top.u_dut.u_ingest.u_ingest_sva.core_ingest_carry_i.window
            == tb_top.u_dut.u_ingest.u_ingest_sva.take_window))
      tb_tests_cover::carry_beat_hits++;
  end
`endif

endmodule
