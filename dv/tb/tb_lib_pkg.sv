package tb_lib_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;

  localparam int unsigned COMMIT_LIMIT = 40000;

  class tb_lib;

    // register access
    static task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
      bit error;
      tb_apb::write(addr, data, error);
      if (error) tb_error($sformatf("apb: write %h = %h gave PSLVERR", addr, data));
    endtask

    static task automatic write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                       input bit expected, output bit error);
      tb_apb::write(addr, data, error);
      if (error !== expected)
        tb_error($sformatf("apb: write %h = %h gave PSLVERR %0d, expected %0d", addr, data, error, expected));
    endtask

    static task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
      bit error;
      tb_apb::read(addr, data, error);
      if (error) tb_error($sformatf("apb: read %h gave PSLVERR", addr));
    endtask

    static task automatic check_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                                    input logic [31:0] mask);
      logic [31:0] data;
      read_reg(addr, data);
      if ((data & mask) !== (expected & mask))
        tb_error($sformatf("apb: read %h = %h, expected %h mask %h", addr, data, expected, mask));
    endtask

    static function logic [APB_ADDR_W-1:0] slot_addr(input int unsigned row, input int unsigned slot);
      return APB_ADDR_W'(REG_CFG_SLOT_BASE + (row * 16 + slot) * 4);
    endfunction

    static function logic [APB_ADDR_W-1:0] llr_addr(input int unsigned column, input int unsigned word);
      return APB_ADDR_W'(REG_CFG_LLR_BASE + column * 64 + word * 4);
    endfunction

    // shadow bank
    static task automatic program_code(input tb_code code);
      logic [31:0] prior_word;
      write_reg(REG_CFG_GEOMETRY, code.geometry_word());
      write_reg(REG_CFG_DECODE, code.decode_word());
      write_reg(REG_CFG_THRESHOLD, code.threshold_word());
      write_reg(REG_CFG_DEADLINE, 32'(code.deadline));
      for (int row = 0; row < code.mb; row++) begin
        for (int slot = 0; slot < SLOTS; slot++) write_reg(slot_addr(row, slot), code.slot_word(row, slot));
      end
      prior_word = {4{8'(code.prior)}};
      for (int column = 0; column < code.nb; column++) begin
        for (int word = 0; word < (code.z + 3) / 4; word++) write_reg(llr_addr(column, word), prior_word);
      end
    endtask

    static task automatic program_osd(input tb_code code);
      write_reg(REG_CFG_OSD, code.osd_word());
      write_reg(REG_CFG_OSD_LIMITS, code.osd_limits_word());
    endtask

    static function logic [APB_ADDR_W-1:0] source_addr(input int unsigned column);
      return APB_ADDR_W'(REG_CFG_ERASURE_SOURCE_BASE + column * 4);
    endfunction

    static task automatic program_erasure(input tb_code code);
      write_reg(REG_CFG_ERASURE, code.erasure_word());
      for (int column = 0; column < NB_MAX; column++) write_reg(source_addr(column), code.source_value(column));
    endtask

    static task automatic wait_commit(output logic [31:0] status);
      bit error;
      int unsigned polls;
      polls = 0;
      do begin
        tb_apb::read(REG_STATUS, status, error);
        polls++;
        if (polls > COMMIT_LIMIT) begin
          tb_error("commit: still busy");
          return;
        end
      end while (status[1] && tb_clock::reset_n);
    endtask

    static task automatic commit(input bit error_expected);
      bit error;
      logic [31:0] status;
      logic [31:0] commit_error;
      tb_apb::write(REG_CMD, 32'h1, error);
      if (error) tb_error("commit: refused with PSLVERR");
      wait_commit(status);
      read_reg(REG_COMMIT_ERROR, commit_error);
      if (!error_expected && commit_error[CERR_W-1:0] != 0)
        tb_error($sformatf("commit: COMMIT_ERROR %h", commit_error));
      if (error_expected && commit_error[CERR_W-1:0] == 0) tb_error("commit: a bad bank was taken");
      if (!error_expected && !status[0]) tb_error("commit: STATUS.configured still 0");
    endtask

    static task automatic set_enable(input bit enable);
      write_reg(REG_CTRL, 32'(enable));
    endtask

    static task automatic configure(input tb_code code);
      program_code(code);
      commit(1'b0);
      set_enable(1'b1);
    endtask

    // stimulus
    static function tb_job new_job(input tb_code code, input int unsigned tag, input job_kind_e kind,
                                   input logic [15:0] outcome);
      tb_job job;
      job = new();
      job.build(code, tag, kind, outcome);
      return job;
    endfunction

    static function tb_job random_job(input tb_code code, input int unsigned tag);
      return new_job(code, tag, (rand_range(0, 2) == 0) ? JOB_STUCK : JOB_ZERO, 16'(rand32()));
    endfunction

    static task automatic send_job(input tb_job job, input int unsigned gap, output bit ok);
      ok = 1'b1;
      for (int k = 0; k < job.beats && ok; k++)
        tb_stream::send(job.data[k], job.user[k], job.last[k], (k == 0) ? gap : 0, ok);
    endtask

    static task automatic send_beats(input tb_job job, input int unsigned first, input int unsigned count,
                                     output bit ok);
      ok = 1'b1;
      for (int k = first; k < first + count && ok; k++)
        tb_stream::send(job.data[k], job.user[k], job.last[k], 0, ok);
    endtask

    static function void expect_job(input tb_job job);
      tb_expect::expect_beat(job.expected, job.expected_mask);
    endfunction

    static task automatic cycles(input int unsigned count);
      tb_clock::wait_cycles(count);
    endtask

    static task automatic drain(input int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (tb_expect::pending() != 0) begin
        @(tb_clock::tick);
        waited++;
        if (waited >= limit) begin
          tb_error($sformatf("drain: %0d decisions missing after %0d cycles", tb_expect::pending(), limit));
          tb_expect::clear();
          return;
        end
      end
    endtask

    // statistics: snapshot, then compare the six counters and one histogram bin
    static task automatic check_stats(input int unsigned decisions, input int unsigned accepts,
                                      input int unsigned converged, input int unsigned frame_errors,
                                      input int unsigned timeouts, input int unsigned tag_gaps,
                                      input int unsigned bin, input int unsigned bin_count);
      logic [31:0] value;
      int unsigned expected[STAT_COUNTERS];
      expected[0] = decisions;
      expected[1] = accepts;
      expected[2] = converged;
      expected[3] = frame_errors;
      expected[4] = timeouts;
      expected[5] = tag_gaps;
      write_reg(REG_CMD, 32'h4);
      for (int index = 0; index < STAT_COUNTERS; index++) begin
        read_reg(APB_ADDR_W'(REG_STAT_BASE + index * 4), value);
        if (value !== expected[index])
          tb_error($sformatf("statistics: counter %0d is %0d, expected %0d", index, value, expected[index]));
      end
      for (int index = 0; index < HIST_BINS; index++) begin
        read_reg(APB_ADDR_W'(REG_HIST_BASE + index * 4), value);
        if (value !== ((index == bin) ? bin_count : 0))
          tb_error($sformatf("statistics: bin %0d is %0d, expected %0d", index, value,
                             (index == bin) ? bin_count : 0));
      end
    endtask

  endclass

endpackage
