package tb_tests_dem_events_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_sliding_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_ports_pkg::tb_tests_ports;
  import tb_tests_osd_pkg::tb_tests_osd;
  import tb_tests_dem_pkg::*;

  // registers, and reset, flush, backpressure and code switches with DEM jobs
  class tb_tests_dem_events extends tb_tests_dem;

    static task automatic write_strobed(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                        input logic [3:0] strobes, input bit expected_error);
      logic [31:0] rdata;
      bit error;
      bit ok;
      tb_apb::transfer(1'b1, addr, data, strobes, rdata, error, ok);
      if (error !== expected_error)
        tb_error($sformatf("dem registers: write %h = %h strobes %b gave PSLVERR %0d, expected %0d", addr, data,
                           strobes, error, expected_error));
    endtask

    static task automatic read_expect(input string label, input logic [APB_ADDR_W-1:0] addr,
                                      input logic [31:0] expected, input logic [31:0] mask, input bit expected_error);
      logic [31:0] value;
      bit error;
      tb_apb::read(addr, value, error);
      if (error !== expected_error)
        tb_error($sformatf("%s: read %h gave PSLVERR %0d, expected %0d", label, addr, error, expected_error));
      if ((value & mask) !== (expected & mask))
        tb_error($sformatf("%s: read %h = %h, expected %h mask %h", label, addr, value, expected, mask));
    endtask

    static function logic [31:0] setting_bits(input int unsigned word);
      logic [32*PERM_SETTING_WORDS_MAX-1:0] wide;
      wide = '0;
      for (int index = 0; index < PERM_SETTING_W; index++) wide[index] = 1'b1;
      return wide[32*word+:32];
    endfunction

    // readable bits of every word of a permutation slot
    static function logic [31:0] perm_bits(input int unsigned word);
      if (word == 0) return 32'h1;
      if (word < PERM_SETTING_WORD) return half_of(lane_mask(Z_MAX), word - PERM_MASK_WORD);
      if (word < PERM_SETTING_WORD + PERM_SETTING_WORDS_MAX) return setting_bits(word - PERM_SETTING_WORD);
      return 32'h0;
    endfunction

    static function logic [31:0] source_bits();
      return 32'h1 | (32'((1 << FLAG_W) - 1) << 8);
    endfunction

    static task automatic check_dem_resets(input string label);
      tb_lib::check_reg(REG_ID, ID_VALUE, '1);
      read_expect(label, REG_CFG_DEM, 32'h0, '1, 1'b0);
      read_expect(label, REG_CFG_DEM_SOURCE, 32'h0, '1, 1'b0);
      read_expect(label, REG_CFG_DEM_COMMIT_MASK, 32'h0, '1, 1'b0);
      read_expect(label, APB_ADDR_W'(REG_CFG_DEM_COMMIT_MASK + 4), 32'h0, '1, 1'b0);
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          for (int word = 0; word < PERM_WORDS; word++) read_expect(label, perm_addr(row, slot, word), 32'h0, '1, 1'b0);
        end
      end
    endtask

    // map, widths, byte strobes and unmapped words of the DEM registers and table words
    static task automatic check_map();
      logic [APB_ADDR_W-1:0] unmapped[$];
      logic [31:0] value;
      logic [31:0] expected;
      string label;

      label = "dem registers, reset";
      check_dem_resets(label);
      tb_lib::check_reg(REG_COMMIT_ERROR, 32'h0, '1);

      label = "dem registers, widths";
      tb_lib::write_reg(REG_CFG_DEM, 32'hFFFF_FFFF);
      read_expect(label, REG_CFG_DEM, 32'(DEM_NX_MAX), '1, 1'b0);
      tb_lib::write_reg(REG_CFG_DEM_SOURCE, 32'hFFFF_FFFF);
      read_expect(label, REG_CFG_DEM_SOURCE, source_bits(), '1, 1'b0);
      for (int half = 0; half < 2; half++) begin
        tb_lib::write_reg(APB_ADDR_W'(REG_CFG_DEM_COMMIT_MASK + 4 * half), 32'hFFFF_FFFF);
        read_expect(label, APB_ADDR_W'(REG_CFG_DEM_COMMIT_MASK + 4 * half), half_of(lane_mask(Z_MAX), half), '1, 1'b0);
      end
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          for (int word = 0; word < PERM_WORDS; word++) begin
            value = rand32();
            tb_lib::write_reg(perm_addr(row, slot, word), value);
            read_expect(label, perm_addr(row, slot, word), value & perm_bits(word), '1, 1'b0);
          end
        end
      end
      for (int word = 0; word < DEM_LLR_WORDS; word++) begin
        value = rand32();
        tb_lib::write_reg(dem_llr_addr(word), value);
        expected = value;
        if (4 * word + 4 > Z_MAX) expected = value & ((32'h1 << (8 * (Z_MAX - 4 * word))) - 1);
        read_expect(label, dem_llr_addr(word), expected, '1, 1'b0);
      end
      for (int logical = 0; logical < LOGICALS; logical++) begin
        for (int half = 0; half < DEM_SUPPORT_HALVES; half++) begin
          value = rand32();
          tb_lib::write_reg(dem_support_addr(logical, half), value);
          read_expect(label, dem_support_addr(logical, half), value & half_of(lane_mask(Z_MAX), half), '1, 1'b0);
        end
      end

      // byte strobes
      label = "dem registers, strobes";
      tb_lib::write_reg(REG_CFG_DEM, 32'h0);
      write_strobed(REG_CFG_DEM, 32'hFFFF_FFFF, 4'b1110, 1'b0);
      read_expect(label, REG_CFG_DEM, 32'h0, '1, 1'b0);
      write_strobed(REG_CFG_DEM, 32'h0000_0002, 4'b0001, 1'b0);
      read_expect(label, REG_CFG_DEM, 32'h2, '1, 1'b0);
      tb_lib::write_reg(REG_CFG_DEM_SOURCE, 32'h0);
      write_strobed(REG_CFG_DEM_SOURCE, 32'hFFFF_FFFF, 4'b0010, 1'b0);
      read_expect(label, REG_CFG_DEM_SOURCE, source_bits() & 32'hFF00, '1, 1'b0);
      tb_lib::write_reg(perm_addr(0, 1, PERM_SETTING_WORD), 32'h0);
      write_strobed(perm_addr(0, 1, PERM_SETTING_WORD), 32'hFFFF_FFFF, 4'b0101, 1'b0);
      read_expect(label, perm_addr(0, 1, PERM_SETTING_WORD), perm_bits(PERM_SETTING_WORD) & 32'h00FF_00FF, '1, 1'b0);
      tb_lib::write_reg(perm_addr(0, 1, PERM_MASK_WORD), 32'h0);
      write_strobed(perm_addr(0, 1, PERM_MASK_WORD), 32'hFFFF_FFFF, 4'b1000, 1'b0);
      read_expect(label, perm_addr(0, 1, PERM_MASK_WORD), perm_bits(PERM_MASK_WORD) & 32'hFF00_0000, '1, 1'b0);
      tb_lib::write_reg(perm_addr(0, 1, 0), 32'h1);
      write_strobed(perm_addr(0, 1, 0), 32'h0, 4'b1110, 1'b0);
      read_expect(label, perm_addr(0, 1, 0), 32'h1, '1, 1'b0);
      tb_lib::write_reg(dem_llr_addr(0), 32'h0);
      write_strobed(dem_llr_addr(0), 32'h8877_6655, 4'b0110, 1'b0);
      read_expect(label, dem_llr_addr(0), 32'h0077_6600, (Z_MAX >= 4) ? 32'hFFFF_FFFF : 32'h0000_FFFF, 1'b0);
      tb_lib::write_reg(dem_support_addr(3, 0), 32'h0);
      write_strobed(dem_support_addr(3, 0), 32'hFFFF_FFFF, 4'b0001, 1'b0);
      read_expect(label, dem_support_addr(3, 0), half_of(lane_mask(Z_MAX), 0) & 32'hFF, '1, 1'b0);

      // unmapped words of the permutation and table space
      label = "dem registers, unmapped";
      unmapped = '{14'h480, 14'h7FC, 14'hC00, 14'hFFC, APB_ADDR_W'(REG_CFG_LLR_BASE + 64 * NB_MAX), 14'h17FC,
                   14'h1FFC, APB_ADDR_W'(REG_CFG_SUPPORT_BASE + 128 * NB_MAX), 14'h2FFC, 14'h3080, 14'h3FFC,
                   APB_ADDR_W'(REG_CFG_LLR_DEM + 4 * DEM_LLR_WORDS)};
      if (MB_MAX < 8) begin
        unmapped.push_back(perm_addr(MB_MAX, 0, 0));
        unmapped.push_back(perm_addr(MB_MAX, 1, PERM_MASK_WORD));
        unmapped.push_back(perm_addr(7, 1, 15));
      end
      if (DEM_LLR_WORDS < 16) unmapped.push_back(APB_ADDR_W'(REG_CFG_LLR_BASE + 4 * DEM_LLR_WORDS));
      if (DEM_SUPPORT_HALVES < 2) begin
        unmapped.push_back(dem_support_addr(0, 1));
        unmapped.push_back(APB_ADDR_W'(REG_CFG_SUPPORT_BASE + 4));
      end
      foreach (unmapped[index]) begin
        read_expect(label, unmapped[index], 32'h0, '1, 1'b1);
        write_strobed(unmapped[index], 32'hFFFF_FFFF, 4'hF, 1'b1);
        read_expect(label, unmapped[index], 32'h0, '1, 1'b1);
      end
      read_expect(label, REG_CFG_DEM, 32'h2, '1, 1'b0);
    endtask

    // every DEM word refused while a commit is busy, and nothing changed by the refused writes
    static task automatic check_busy_refusals(input tb_code code, input tb_dem dem);
      logic [APB_ADDR_W-1:0] addresses[$];
      logic [31:0] previous[$];
      logic [31:0] value;
      logic [31:0] status;
      tb_job job;
      bit error;
      bit ok;
      string label;

      label = "dem registers, commit busy";
      addresses = '{REG_CFG_DEM, REG_CFG_DEM_SOURCE, REG_CFG_DEM_COMMIT_MASK, perm_addr(0, 0, 0),
                    perm_addr(1, 1, PERM_MASK_WORD), perm_addr(0, 1, PERM_SETTING_WORD), dem_llr_addr(0),
                    dem_support_addr(0, 0), dem_support_addr(LOGICALS - 1, 0)};
      foreach (addresses[index]) begin
        tb_lib::read_reg(addresses[index], value);
        previous.push_back(value);
      end

      // a stuck job of the active bank holds the commit until its decision
      job = tb_tests_osd::failed_job(code);
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
      if (error) tb_error({label, ": commit refused"});
      foreach (addresses[index]) write_strobed(addresses[index], ~previous[index], 4'hF, 1'b1);
      write_strobed(REG_CMD, DEM_CMD_COMMIT, 4'hF, 1'b1);
      tb_lib::read_reg(REG_STATUS, status);
      if (!status[1]) tb_error({label, ": the commit ended before the refused writes"});
      foreach (addresses[index]) read_expect(label, addresses[index], previous[index], '1, 1'b0);
      tb_lib::drain(5000);
      tb_lib::wait_commit(status);
      tb_lib::check_reg(REG_COMMIT_ERROR, 32'h0, '1);
      foreach (addresses[index])
        read_expect({label, ", after the commit"}, addresses[index], previous[index], '1, 1'b0);
    endtask

    // cycles from the completion of a commit write to the first configuration write taken, with a write every
    // other cycle from the given offset, so the first one taken lands one or two cycles after the last busy one
    static task automatic busy_probe(input int unsigned offset, output int unsigned cycles);
      logic [31:0] value;
      longint unsigned written;
      bit error;
      tb_lib::read_reg(REG_CFG_DEADLINE, value);
      tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
      written = tb_clock::cycle;
      if (error) tb_error("dem registers: commit refused");
      repeat (offset) @(tb_clock::tick);
      do begin
        tb_apb::write(REG_CFG_DEADLINE, value, error);
      end while (error && tb_clock::cycle < written + 4000);
      cycles = int'(tb_clock::cycle - written);
      tb_lib::wait_commit(value);
    endtask

    static task automatic busy_time(output int unsigned cycles);
      int unsigned even;
      int unsigned odd;
      busy_probe(0, even);
      busy_probe(1, odd);
      cycles = (even < odd) ? even : odd;
    endtask

    // cycles from the completion of the first commit write after reset to TREADY high
    static task automatic first_ready(input tb_code code, input tb_dem dem, output int unsigned cycles);
      logic [31:0] status;
      bit error;
      tb_reset::apply(3, 2);
      tb_scoreboard_state::clear_received();
      tb_lib::program_code(code);
      tb_lib::program_osd(code);
      program_dem(dem);
      tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
      if (error) tb_error("dem registers: first commit refused");
      cycles = 0;
      while (tb_probe::dut.s_axis_tready !== 1'b1 && cycles < 400) begin
        @(tb_clock::tick);
        cycles++;
      end
      tb_lib::wait_commit(status);
      tb_lib::set_enable(1'b1);
    endtask

    // commit check and copy times at the ports, and the DEM words copied once written
    static task automatic check_times(input tb_code code, input tb_dem dem);
      tb_dem plain;
      tb_job job;
      int unsigned ready[2];
      int unsigned busy[4];
      int calibration;
      int unsigned expected[4];
      int unsigned latency;
      string label;

      label = "dem registers, commit times";
      plain = dem.copy();
      plain.nx = 0;
      first_ready(code, plain, ready[0]);
      first_ready(code, dem, ready[1]);
      expect_difference(label, "first TREADY after the first commit, NX 4 against NX 0", ready[1], ready[0],
                        MB_MAX + 1);
      tb_info($sformatf("%s: TREADY high %0d cycles after the first commit write with NX 0, %0d with NX %0d", label,
                        ready[0], ready[1], dem.nx));

      // NX 0 and NX > 0 before any DEM word is written since reset, then both again after
      expected[0] = MB_MAX + 2 * NB_MAX + 5;
      expected[1] = 2 * MB_MAX + 2 * NB_MAX + 6;
      expected[2] = 2 * MB_MAX + 2 * NB_MAX + 8;
      expected[3] = MB_MAX + 2 * NB_MAX + 7;
      tb_lib::write_reg(REG_CFG_DEM, 32'h0);
      busy_time(busy[0]);
      tb_lib::write_reg(REG_CFG_DEM, 32'(dem.nx));
      busy_time(busy[1]);
      program_dem_tables(dem);
      busy_time(busy[2]);
      tb_lib::write_reg(REG_CFG_DEM, 32'h0);
      busy_time(busy[3]);
      calibration = int'(busy[0]) - int'(expected[0]);
      tb_info($sformatf("%s: first configuration write taken %0d cycles after the commit write, NX 0", label, busy[0]));
      for (int index = 0; index < 4; index++) begin
        tb_info($sformatf("%s: case %0d busy for %0d cycles, %0d expected", label, index,
                          int'(busy[index]) - calibration, expected[index]));
        if (int'(busy[index]) - calibration != int'(expected[index]))
          tb_error($sformatf("%s: case %0d (%s) busy for %0d cycles, expected %0d", label, index,
                             (index == 0) ? "NX 0, no DEM word written" : (index == 1) ? "NX > 0, no DEM word written" :
                             (index == 2) ? "NX > 0, DEM words written" : "NX 0, DEM words written",
                             int'(busy[index]) - calibration, expected[index]));
      end

      // DEM words written with NX 0 and committed, then NX alone committed
      label = "dem registers, DEM words copied at NX 0";
      tb_lib::write_reg(REG_CFG_DEM, 32'h0);
      for (int word = 0; word < DEM_LLR_WORDS; word++) tb_lib::write_reg(dem_llr_addr(word), 32'hECEC_ECEC);
      tb_lib::commit(1'b0);
      read_expect(label, dem_llr_addr(0), 32'hECEC_ECEC, '1, 1'b0);
      for (int word = 0; word < DEM_LLR_WORDS; word++) tb_lib::write_reg(dem_llr_addr(word), 32'h0A0A_0A0A);
      tb_lib::commit(1'b0);
      read_expect(label, dem_llr_addr(0), 32'h0A0A_0A0A, '1, 1'b0);
      tb_lib::write_reg(REG_CFG_DEM, 32'(dem.nx));
      tb_lib::commit(1'b0);
      read_expect(label, dem_llr_addr(DEM_LLR_WORDS - 1), 32'h0A0A_0A0A, '1, 1'b0);
      single_run(label, tb_tests_osd::zero_job(code), latency);
    endtask

    // commit rules 11 to 13 on the small codes
    static task automatic check_rule(input string label, input logic [31:0] bits);
      logic [31:0] value;
      bit error;
      tb_lib::write_reg(REG_IRQ_STATUS, 32'h3);
      tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
      if (error) tb_error({label, ": commit write refused"});
      tb_lib::wait_commit(value);
      tb_lib::read_reg(REG_COMMIT_ERROR, value);
      if (value !== bits) tb_error($sformatf("%s: COMMIT_ERROR %h, expected %h", label, value, bits));
      tb_lib::check_reg(REG_IRQ_STATUS, (bits != 0) ? 32'h2 : 32'h1, 32'h3);
    endtask

    static task automatic check_rules(input tb_code code, input tb_dem dem);
      logic [31:0] connect;
      logic [31:0] weight;
      logic [31:0] sliding;
      tb_code geometry;

      connect = 32'(1) << CERR_DEM_CONNECT;
      weight = 32'(1) << CERR_DEM_WEIGHT;
      sliding = 32'(1) << CERR_DEM_SLIDING;
      tb_lib::program_code(code);
      program_dem(dem);
      check_rule("dem rules, good bank", 32'h0);

      // NX above Z_MAX
      if (Z_MAX < DEM_NX_MAX) begin
        tb_lib::write_reg(REG_CFG_DEM, 32'(Z_MAX + 1));
        check_rule("dem rules, NX above Z_MAX", connect);
      end

      // a connected DEM column at or above NX, then NX 0 written alone
      tb_lib::write_reg(REG_CFG_DEM, 32'h1);
      check_rule("dem rules, DEM column at or above NX connected", connect);
      tb_lib::write_reg(REG_CFG_DEM, 32'h0);
      check_rule("dem rules, NX 0 alone", 32'h0);
      tb_lib::write_reg(REG_CFG_DEM, 32'(dem.nx));

      // a mask bit at or above Z
      tb_lib::write_reg(perm_addr(0, 0, PERM_MASK_WORD), 32'(lane_mask(code.z + 1)));
      check_rule("dem rules, mask bit at Z", connect);
      tb_lib::write_reg(perm_addr(0, 0, PERM_MASK_WORD), 32'(dem.mask[0][0]));

      // one check connected to one DEM column through both slots
      for (int word = 0; word < PERM_SETTING_WORDS; word++)
        tb_lib::write_reg(perm_addr(0, 1, PERM_SETTING_WORD + word), dem.setting_word(0, 0, word));
      tb_lib::write_reg(perm_addr(0, 1, PERM_MASK_WORD), 32'h1);
      check_rule("dem rules, one check twice on one column", weight);
      tb_lib::write_reg(perm_addr(0, 1, PERM_MASK_WORD), 32'h0);

      // slots of block-rows at or above MB, and a stale circulant at an enabled position, refuse nothing
      if (MB_MAX > code.mb) begin
        tb_lib::write_reg(perm_addr(code.mb, 0, 0), 32'h1);
        tb_lib::write_reg(perm_addr(code.mb, 0, PERM_MASK_WORD), 32'(lane_mask(Z_MAX)));
        tb_lib::write_reg(perm_addr(code.mb, 1, 0), 32'h1);
        tb_lib::write_reg(perm_addr(code.mb, 1, PERM_MASK_WORD), 32'(lane_mask(Z_MAX)));
      end
      tb_lib::write_reg(tb_lib::slot_addr(0, PERM_FIRST_SLOT), 32'h0001_0000 | (32'(NB_MAX - 1) << 8));
      check_rule("dem rules, stale slots outside the code", 32'h0);

      // a DEM column with an edge in a committed block-row and no commit mask bit
      geometry = new();
      geometry.mb = code.mb;
      geometry.nb = code.nb;
      geometry.z = code.z;
      geometry.rounds = 2;
      geometry.beats_per_round = 1;
      tb_lib::write_reg(REG_CFG_GEOMETRY, geometry.geometry_word());
      tb_lib::write_reg(REG_CFG_SLIDING, 32'h1 | (32'h1 << 4));
      tb_lib::write_reg(REG_CFG_COMMIT_MASK, 32'h3);
      tb_lib::write_reg(REG_CFG_DEM_COMMIT_MASK, 32'h0);
      check_rule("dem rules, sliding without the DEM commit mask", sliding);
      tb_lib::write_reg(REG_CFG_DEM_COMMIT_MASK, 32'(dem.committed(code, 1)));
      check_rule("dem rules, sliding with the DEM commit mask", 32'h0);
      tb_lib::write_reg(REG_CFG_DEM_COMMIT_MASK, 32'h0);
      tb_lib::write_reg(REG_CFG_DEM, 32'h0);
      check_rule("dem rules, sliding with NX 0", 32'h0);
      tb_lib::write_reg(REG_CFG_SLIDING, 32'h0);
      tb_lib::write_reg(REG_CFG_COMMIT_MASK, 32'h0);
      tb_lib::write_reg(tb_lib::slot_addr(0, PERM_FIRST_SLOT), 32'h0);
    endtask

    static task automatic test_registers();
      tb_code code;
      tb_dem dem;

      check_map();
      small_codes(K_MAX, code, dem);
      start(code, dem);
      check_busy_refusals(code, dem);
      check_rules(code, dem);
      check_times(code, dem);
      tb_tests_osd::check_counters("dem registers", unconverged_decisions(), code.check_mask);
    endtask

    // reset, flush, backpressure and code switch

    static task automatic test_reset();
      tb_code code;
      tb_dem dem;
      tb_job job;
      tb_job first;
      tb_sliding_code slide;
      tb_dem slide_dem;
      tb_attempt attempt;
      tb_attempt good;
      logic [APB_ADDR_W-1:0] address;
      logic [31:0] value;
      int unsigned latency;
      int unsigned runs;
      int unsigned taken;
      bit reset_seen;
      bit error;
      bit ok;
      string label;

      small_codes(K_MAX, code, dem);
      start(code, dem);
      single_run("dem reset", dem_error_job(code, dem, 0, 1'b1), latency);

      for (int round = 0; round < 8; round++) begin
        tb_scoreboard_state::clear_received();
        if (round % 2 == 0) begin
          label = $sformatf("dem reset %0d, frame with an error on a DEM column in flight", round);
          job = dem_error_job(code, dem, round % 2, 1'b1);
          tb_lib::send_job(job, 0, ok);
          tb_lib::cycles(latency / 4 + round * latency / 12);
          tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        end else begin
          label = $sformatf("dem reset %0d, in traffic", round);
          tb_sequencer_state::mode = READY_RANDOM;
          tb_sequencer_state::ready_percent = 70;
          tb_stream::gap_max = 3;
          reset_seen = 1'b0;
          fork
            begin
              do begin
                job = small_job(code, dem, dem.nx, rand_range(0, 3));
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

        // an access to a DEM register in the first cycle after reset
        first = dem_error_job(code, dem, 1, 1'b1);
        tb_stream::present(first.data[0], first.user[0], first.last[0]);
        case (round % 4)
          0: address = REG_CFG_DEM;
          1: address = perm_addr(1, 0, 0);
          2: address = REG_CFG_DEM_SOURCE;
          default: address = perm_addr(0, 1, PERM_SETTING_WORD);
        endcase
        if (round < 4) begin
          tb_apb::read(address, value, error);
          if (error || value !== 32'h0)
            tb_error($sformatf("%s: first access read %h = %h with PSLVERR %0d", label, address, value, error));
        end else begin
          tb_apb::write(address, 32'h1, error);
          if (error) tb_error($sformatf("%s: first access, write %h refused", label, address));
        end
        if (tb_tests_ports::last_setup_cycle != tb_tests_ports::reset_release_cycle)
          tb_error($sformatf("%s: setup phase %0d cycles after reset", label,
                             tb_tests_ports::last_setup_cycle - tb_tests_ports::reset_release_cycle));
        if (round >= 4) begin
          read_expect(label, address, 32'h1, '1, 1'b0);
          tb_lib::write_reg(address, 32'h0);
        end
        check_dem_resets(label);
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h1F);
        tb_stream::wait_accept(30, ok);
        if (ok) tb_error({label, ": a beat was taken before the first commit"});

        // the same bank again, then DEM frames count from zero
        tb_lib::expect_job(first);
        fork
          begin
            load(code, dem);
            tb_lib::commit(1'b0);
            tb_lib::set_enable(1'b1);
          end
          tb_stream::wait_accept(0, ok);
        join
        tb_lib::send_beats(first, 1, first.beats - 1, ok);
        for (int index = 0; index < 4; index++) begin
          job = small_job(code, dem, dem.nx, index);
          tb_lib::expect_job(job);
          tb_lib::send_job(job, rand_range(0, 5), ok);
        end
        tb_lib::drain(5000);
        runs = unconverged_decisions();
        tb_tests_osd::check_counters(label, runs, code.check_mask);
        if (error_count != 0) return;
      end

      // reset in mid-attempt, its later beats dropped, the next attempt decided
      slide = sliding_small_code(1, 8);
      slide.deadline = DEM_DEADLINE_MAX;
      sliding_dem(slide, slide.z, 70, slide_dem);
      for (int round = 0; round < 3; round++) begin
        start_sliding(slide, slide_dem);
        attempt = tb_slide::new_attempt(slide, tb_tests_osd::tag, (round == 1) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, 6,
                                        16'(rand32()));
        tb_tests_osd::tag++;
        taken = 2 + 3 * round;
        label = $sformatf("dem reset, sliding, reset after %0d beats", taken);
        tb_slide::send_spaced(attempt, 0, taken, slide.window_cycles() + DEM_JOB_EXTRA, ok);
        tb_lib::cycles(rand_range(0, 60));
        tb_reset::apply(rand_range(2, 5), rand_range(1, 8));
        tb_scoreboard_state::clear_received();
        check_dem_resets(label);
        tb_sequencer_state::mode = READY_ALWAYS;
        tb_tests_osd::fill_support(slide, 1'b0);
        load_sliding(slide, slide_dem);
        tb_lib::commit(1'b0);
        tb_lib::set_enable(1'b1);
        tb_slide::send(attempt, taken, attempt.beats - taken, 0, ok);
        tb_lib::cycles(20);
        if (tb_scoreboard_state::received.size() != 0)
          tb_error($sformatf("%s: %0d decisions after the reset, expected none", label,
                             tb_scoreboard_state::received.size()));
        good = tb_slide::new_attempt(slide, tb_tests_osd::tag, ATTEMPT_ZERO, 1, 16'(rand32()));
        tb_tests_osd::tag++;
        tb_slide::expect_attempt(good);
        tb_slide::send_spaced(good, 0, good.beats, slide.window_cycles() + DEM_JOB_EXTRA, ok);
        tb_lib::drain(5000);
        tb_lib::cycles(8);
        tb_slide::check_window_counters(label, good.windows, 0);
        tb_slide::check_counter(label, 0, 1);
        tb_slide::check_counter(label, 3, 0);
      end
    endtask

    static task automatic test_flush();
      tb_code code;
      tb_dem dem;
      tb_job job;
      tb_job partial;
      tb_job good;
      tb_sliding_code slide;
      tb_dem slide_dem;
      tb_attempt attempt;
      int unsigned latency;
      int unsigned taken;
      int unsigned windows;
      int into_osd;
      longint unsigned closed;
      logic [31:0] value;
      string label;
      bit ok;

      small_codes(K_MAX, code, dem);
      start(code, dem);
      single_run("dem flush", dem_error_job(code, dem, 0, 1'b1), latency);
      tb_lib::write_reg(REG_IRQ_ENABLE, DEM_IRQ_FRAME);
      for (int step = -8; step <= 8; step += 8) begin
        label = $sformatf("dem flush, %0d cycles from the middle of OSD", step);
        // a flush with no job open changes nothing
        job = dem_error_job(code, dem, 1, 1'b1);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        closed = tb_clock::cycle;
        into_osd = int'(latency) - int'(osd_bound(code, dem) / 2) - 4 + step;
        tb_tests_osd::wait_until(closed + longint'(into_osd - 3));
        tb_lib::read_reg(REG_STATUS, value);
        if (!value[4])
          tb_error($sformatf("%s: decoder idle %0d cycles after the last beat", label, tb_clock::cycle - closed));
        tb_lib::write_reg(REG_CMD, DEM_CMD_FLUSH);
        tb_lib::drain(5000);
        tb_lib::cycles(3);
        tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, DEM_IRQ_FRAME);
        if (tb_probe::dut.irq) tb_error("dem flush: irq_o high after a flush with no job open");

        // a job open behind the frame in OSD is closed, the frame is not
        job = dem_error_job(code, dem, 0, 1'b1);
        partial = dem_error_job(code, dem, 1, 1'b1);
        tb_lib::expect_job(job);
        tb_expect::expect_beat(partial.frame_error_beat(16'h0), BEAT_ALL);
        tb_lib::send_job(job, 0, ok);
        closed = tb_clock::cycle;
        tb_lib::send_beats(partial, 0, 1, ok);
        tb_tests_osd::wait_until(closed + longint'(into_osd - 2));
        tb_lib::write_reg(REG_CMD, DEM_CMD_FLUSH);
        tb_lib::drain(5000);
        tb_lib::check_reg(REG_IRQ_STATUS, DEM_IRQ_FRAME, DEM_IRQ_FRAME);
        tb_lib::write_reg(REG_IRQ_STATUS, DEM_IRQ_FRAME);

        // the flushed job's last beat is dropped under discard, the next job is decoded
        tb_lib::send_beats(partial, 1, partial.beats - 1, ok);
        good = small_job(code, dem, dem.nx, (step < 0) ? 2 : 3);
        tb_lib::expect_job(good);
        tb_lib::send_job(good, 0, ok);
        tb_lib::drain(5000);
      end
      tb_tests_osd::check_counters("dem flush", unconverged_decisions(), code.check_mask);
      tb_lib::check_reg(REG_STATUS, 32'h0, 32'h18);
      tb_lib::write_reg(REG_IRQ_ENABLE, 32'h0);

      // flush at points through an attempt
      slide = sliding_small_code(1, 8);
      slide.deadline = DEM_DEADLINE_MAX;
      sliding_dem(slide, slide.z, 70, slide_dem);
      start_sliding(slide, slide_dem);
      windows = 0;
      for (int round = 0; round < 4; round++) begin
        taken = 1 + 2 * round;
        attempt = tb_slide::new_attempt(slide, tb_tests_osd::tag, (round % 2 == 0) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, 6,
                                        16'(rand32()));
        tb_tests_osd::tag++;
        label = $sformatf("dem flush, sliding, flush after %0d beats", taken);
        tb_expect::expect_beat(attempt.frame_error_beat(16'h0), BEAT_ALL);
        tb_slide::send_spaced(attempt, 0, taken, slide.window_cycles() + DEM_JOB_EXTRA, ok);
        tb_lib::cycles(slide.window_cycles() + DEM_JOB_EXTRA + 8);
        tb_lib::write_reg(REG_CMD, DEM_CMD_FLUSH);
        for (int k = 0; k < int'(taken); k++) if (attempt.ends_window(k)) windows++;
        tb_slide::send(attempt, taken, attempt.beats - taken, 0, ok);
        tb_lib::cycles(20);
        tb_lib::check_reg(REG_STATUS, 32'h0, 32'h8);
        attempt = tb_slide::new_attempt(slide, tb_tests_osd::tag, ATTEMPT_ZERO, 1, 16'(rand32()));
        tb_tests_osd::tag++;
        tb_slide::expect_attempt(attempt);
        tb_slide::send_spaced(attempt, 0, attempt.beats, slide.window_cycles() + DEM_JOB_EXTRA, ok);
        tb_lib::drain(5000);
        windows += attempt.windows;
        if (error_count != 0) return;
      end
      tb_lib::cycles(8);
      tb_slide::check_window_counters("dem flush, sliding", windows, 0);
      tb_slide::check_counter("dem flush, sliding", 0, 8);
      tb_slide::check_counter("dem flush, sliding", 3, 4);
    endtask

    static task automatic test_backpressure();
      tb_code code;
      tb_dem dem;
      tb_job job;
      tb_sliding_code slide;
      tb_dem slide_dem;
      tb_attempt attempt;
      int unsigned stalls;
      int unsigned windows;
      bit ok;

      small_codes(K_MAX, code, dem);
      code.deadline = osd_job_bound(code, dem) + 4;
      start(code, dem);
      tb_sequencer_state::mode = READY_STALLED;
      fork
        begin
          for (int index = 0; index < 14; index++) begin
            job = small_job(code, dem, dem.nx, index % 4);
            tb_lib::expect_job(job);
            tb_lib::send_job(job, 0, ok);
          end
        end
        begin
          tb_lib::cycles(2500);
          if (tb_scoreboard_state::received.size() != 0)
            tb_error("dem backpressure: a decision left while TREADY was low");
          stalls = tb_aggregator_state::stall_cycles;
          if (stalls < 1500) tb_error($sformatf("dem backpressure: aggregator stalled for only %0d cycles", stalls));
          tb_info($sformatf("dem backpressure: aggregator stalled %0d cycles", stalls));
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);

      // random ready while frames keep coming back to back
      tb_sequencer_state::mode = READY_RANDOM;
      tb_sequencer_state::ready_percent = 20;
      for (int index = 0; index < 12; index++) begin
        job = small_job(code, dem, dem.nx, (index % 2 == 0) ? 2 : 3);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
      end
      tb_lib::drain(20000);
      tb_sequencer_state::mode = READY_ALWAYS;
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("dem backpressure: %0d jobs timed out", tb_scoreboard_state::timeouts));
      tb_tests_osd::check_counters("dem backpressure", unconverged_decisions(), code.check_mask);

      // sliding attempts behind a stalled decision stream
      slide = sliding_small_code(1, 8);
      sliding_dem(slide, slide.z, 70, slide_dem);
      slide.deadline = job_bound(slide, slide_dem) + 4;
      start_sliding(slide, slide_dem);
      tb_sequencer_state::mode = READY_STALLED;
      windows = 0;
      fork
        begin
          for (int index = 0; index < 14; index++) begin
            attempt = tb_slide::new_attempt(slide, tb_tests_osd::tag, (index % 3 == 1) ? ATTEMPT_ZERO : ATTEMPT_RANDOM,
                                            index % 4, 16'(rand32()));
            tb_tests_osd::tag++;
            tb_slide::expect_attempt(attempt);
            windows += attempt.windows;
            tb_slide::send(attempt, 0, attempt.beats, 0, ok);
          end
        end
        begin
          tb_lib::cycles(2500);
          if (tb_scoreboard_state::received.size() != 0)
            tb_error("dem backpressure, sliding: a decision left while TREADY was low");
          if (tb_probe::dut.s_axis_tready !== 1'b0)
            tb_error("dem backpressure, sliding: TREADY high after 2500 stalled cycles");
          tb_sequencer_state::mode = READY_ALWAYS;
        end
      join
      tb_lib::drain(20000);
      tb_lib::cycles(8);
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("dem backpressure, sliding: %0d attempts timed out", tb_scoreboard_state::timeouts));
      tb_lib::write_reg(REG_CMD, DEM_CMD_SNAPSHOT);
      tb_lib::check_reg(REG_STAT_WINDOWS, 32'(windows), '1);
      tb_slide::check_counter("dem backpressure, sliding", 0, 14);
    endtask

    // commit of the other bank while a job of the old one is in the decoder, or open at ingest
    static task automatic switch_run(input string label, input tb_code code, input tb_dem dem, input tb_dem old_dem,
                                     input tb_dem new_dem, input int unsigned latency, input bit open_job);
      tb_job job;
      tb_job next;
      logic [31:0] previous_status;
      logic [31:0] value;
      bit error;
      bit ok;

      program_dem(new_dem);
      tb_lib::read_reg(REG_STATUS, previous_status);
      job = dem_error_job(code, dem, 0, old_dem.nx > 0);
      tb_lib::expect_job(job);
      if (open_job) begin
        tb_lib::send_beats(job, 0, 1, ok);
        tb_lib::cycles(4);
      end else begin
        tb_lib::send_job(job, 0, ok);
        tb_lib::cycles(latency / 2 - 2 * MB_MAX - 8);
      end
      tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
      if (error) tb_error({label, ": commit refused"});
      tb_lib::cycles(2 * MB_MAX + 8);
      tb_lib::read_reg(REG_STATUS, value);
      if (value[1] !== 1'b1 || value[2] === previous_status[2])
        tb_error($sformatf("%s: STATUS %h, %h before the commit, expected the new bank active and the commit busy",
                           label, value, previous_status));
      if (open_job) tb_lib::send_beats(job, 1, job.beats - 1, ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);
      tb_lib::check_reg(REG_COMMIT_ERROR, 32'h0, '1);
      read_expect({label, ", shadow after the copy"}, tb_lib::llr_addr(0, 0), {4{8'(code.prior)}}, '1, 1'b0);
      read_expect({label, ", shadow after the copy"}, dem_llr_addr(0), {4{8'(dem.prior)}}, '1, 1'b0);

      for (int kind = 0; kind < 4; kind++) begin
        next = small_job(code, dem, new_dem.nx, kind);
        tb_lib::expect_job(next);
        tb_lib::send_job(next, 0, ok);
      end
      tb_lib::drain(5000);
      tb_info($sformatf("%s: %s, then bank with NX %0d", label, beat_text(job.expected), new_dem.nx));
    endtask

    static task automatic test_code_switch();
      tb_code code;
      tb_dem dem;
      tb_dem banks[$];
      tb_dem empty;
      tb_dem circulant;
      bit open[$];
      int unsigned latency;
      tb_sliding_code slide;
      tb_dem slide_dem;
      tb_attempt attempt;
      logic [31:0] value;
      bit error;
      bit ok;

      small_codes(K_MAX, code, dem);
      // NX 0 with the enables kept (positions empty), NX 0 with the enables clear
      empty = dem.copy();
      empty.nx = 0;
      circulant = dem.copy();
      circulant.nx = 0;
      circulant.clear_slots();
      banks = '{dem, empty, dem, circulant, dem, empty, dem};
      open = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1};
      start(code, dem);
      single_run("dem code switch", dem_error_job(code, dem, 0, 1'b1), latency);
      for (int index = 1; index < banks.size(); index++) begin
        switch_run($sformatf("dem code switch %0d, NX %0d to NX %0d, %s", index, banks[index-1].nx, banks[index].nx,
                             open[index] ? "job open at the commit" : "job decoding at the commit"), code, dem,
                   banks[index-1], banks[index], latency, open[index]);
        if (error_count != 0) return;
      end
      tb_tests_osd::check_counters("dem code switch", unconverged_decisions(), code.check_mask);

      // an attempt open across a commit that switches the DEM columns off keeps its bank
      slide = sliding_small_code(1, 8);
      slide.deadline = DEM_DEADLINE_MAX;
      sliding_dem(slide, slide.z, 70, slide_dem);
      start_sliding(slide, slide_dem);
      for (int index = 0; index < 4; index++) begin
        attempt = tb_slide::new_attempt(slide, tb_tests_osd::tag, (index % 2 == 0) ? ATTEMPT_ZERO : ATTEMPT_RANDOM, 3,
                                        16'(rand32()));
        tb_tests_osd::tag++;
        tb_slide::expect_attempt(attempt);
        tb_slide::send_spaced(attempt, 0, 4, slide.window_cycles() + DEM_JOB_EXTRA, ok);
        tb_lib::write_reg(REG_CFG_DEM, (index % 2 == 0) ? 32'h0 : 32'(slide_dem.nx));
        tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
        if (error) tb_error("dem code switch, sliding: commit refused");
        tb_slide::send_spaced(attempt, 4, attempt.beats - 4, slide.window_cycles() + DEM_JOB_EXTRA, ok);
        tb_lib::drain(5000);
        tb_lib::wait_commit(value);
        tb_lib::check_reg(REG_COMMIT_ERROR, 32'h0, '1);
      end
      tb_lib::cycles(4);
      tb_lib::write_reg(REG_CMD, DEM_CMD_SNAPSHOT);
      tb_slide::check_counter("dem code switch, sliding", 0, 4);
      tb_slide::check_counter("dem code switch, sliding", 3, 0);
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "dem_registers": test_registers();
        "dem_reset": test_reset();
        "dem_flush": test_flush();
        "dem_backpressure": test_backpressure();
        "dem_code_switch": test_code_switch();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
