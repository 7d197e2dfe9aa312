package tb_timing_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;

  localparam int unsigned BANK_A = 0;
  localparam int unsigned BANK_B = 1;
  localparam int unsigned DEADLINE_MAX = 4095;
  localparam string JOB_FILE = "timing_jobs.vec";

  // one job of the model's job file, with the decision the model expects under its bank
  class tb_file_job;
    int unsigned beats = 0;
    logic [63:0] data[8];
    logic [TUSER_W-1:0] user[8];
    bit last[8];
    logic [63:0] expected;

    function logic [15:0] outcome();
      return user[beats-1][TUSER_W-1:TAG_W+ROUND_W];
    endfunction

    function logic [63:0] expected_as(input int unsigned new_tag);
      logic [63:0] beat;
      beat = expected;
      beat[TAG_W-1:0] = TAG_W'(new_tag);
      return beat;
    endfunction

    function logic [63:0] timeout_as(input int unsigned new_tag);
      return make_beat(new_tag, 1'b0, 1'b0, STATUS_TIMEOUT, 0, 0, 0, outcome());
    endfunction
  endclass

  // jobs and bank programs from the model, and the stimulus the timing tests build on them
  class tb_timing;
    static tb_file_job jobs[2][$];
    static logic [APB_ADDR_W-1:0] config_addr[2][$];
    static logic [31:0] config_data[2][$];
    static bit loaded = 1'b0;

    // the model writes bank A, commits, then writes bank B on top of it and commits again
    static task automatic load();
      string folder;
      string path;
      string line;
      string op;
      int fd;
      int fields;
      int unsigned section;
      logic [63:0] value_a;
      logic [63:0] value_b;
      logic [63:0] value_c;
      logic [63:0] pending;
      bit has_pending;
      tb_file_job job;

      if (loaded) return;
      if (!$value$plusargs("VECTOR_DIR=%s", folder)) begin
        tb_error("timing: no +VECTOR_DIR given, so the model's job file cannot be read");
        return;
      end
      path = {folder, "/", JOB_FILE};
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_error($sformatf("timing: cannot open %s", path));
        return;
      end
      section = 0;
      has_pending = 1'b0;
      job = new();
      while ($fgets(line, fd) != 0) begin
        fields = $sscanf(line, "%s", op);
        if (fields < 1 || op.len() == 0 || op[0] == "#") continue;
        case (op)
          "W": begin
            fields = $sscanf(line, "%s %h %h", op, value_a, value_b);
            if (fields != 3) tb_error($sformatf("timing: bad line in %s: %s", path, line));
            else if (value_a >= 64'(REG_CFG_GEOMETRY) && section < 2) begin
              config_addr[section].push_back(APB_ADDR_W'(value_a));
              config_data[section].push_back(32'(value_b));
            end
          end
          "C": section++;
          "D": begin
            fields = $sscanf(line, "%s %h", op, pending);
            has_pending = (fields == 2);
          end
          "B": begin
            fields = $sscanf(line, "%s %h %h %h", op, value_a, value_b, value_c);
            if (fields != 4 || job.beats == 8 || section == 0 || section > 2) begin
              tb_error($sformatf("timing: bad beat in %s: %s", path, line));
            end else begin
              job.data[job.beats] = value_a;
              job.user[job.beats] = TUSER_W'(value_b);
              job.last[job.beats] = value_c[0];
              job.beats++;
              if (value_c[0]) begin
                if (!has_pending) tb_error($sformatf("timing: job without a decision in %s", path));
                job.expected = pending;
                has_pending = 1'b0;
                jobs[section-1].push_back(job);
                job = new();
              end
            end
          end
          "Q", "R", "E", "G", "X": ;
          default: tb_error($sformatf("timing: unexpected operation %s in %s", op, path));
        endcase
      end
      $fclose(fd);
      if (jobs[BANK_A].size() == 0 || jobs[BANK_A].size() != jobs[BANK_B].size())
        tb_error($sformatf("timing: %0d and %0d jobs read from %s", jobs[BANK_A].size(),
                           jobs[BANK_B].size(), path));
      loaded = 1'b1;
    endtask

    // shadow bank: bank A in full, bank B as the model's changes on top of it
    static task automatic write_bank(input int unsigned bank, input int unsigned deadline);
      for (int section = 0; section <= int'(bank); section++) begin
        for (int index = 0; index < config_addr[section].size(); index++)
          tb_lib::write_reg(config_addr[section][index], config_data[section][index]);
      end
      tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
    endtask

    static task automatic activate(input int unsigned bank, input int unsigned deadline);
      write_bank(bank, deadline);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
    endtask

    // the shadow equals the active bank after a commit, so a new deadline needs one write
    static task automatic set_deadline(input int unsigned deadline);
      tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
      tb_lib::commit(1'b0);
    endtask

    static function tb_file_job job(input int unsigned bank, input int unsigned index);
      return jobs[bank][index];
    endfunction

    // index of the first bank-A job with the given convergence and iteration count, or at least
    // that count
    static function int find(input bit converged, input int unsigned iterations, input bit at_least);
      decision_beat_t beat;
      for (int index = 0; index < jobs[BANK_A].size(); index++) begin
        beat = jobs[BANK_A][index].expected;
        if (beat.converged == converged
            && (beat.iterations == iterations || (at_least && beat.iterations > iterations)))
          return index;
      end
      tb_error($sformatf("timing: no job in the job file with converged %0d and %0d iterations", converged,
                         iterations));
      return 0;
    endfunction

    static task automatic send(input tb_file_job job, input int unsigned tag, input int unsigned gap,
                               output bit ok);
      logic [TUSER_W-1:0] user;
      ok = 1'b1;
      for (int k = 0; k < job.beats && ok; k++) begin
        user = job.user[k];
        user[TAG_W-1:0] = TAG_W'(tag);
        tb_stream::send(job.data[k], user, job.last[k], (k == 0) ? gap : 0, ok);
      end
    endtask

    // one beat presented so that the port accepts it at the edge numbered cycle, when TREADY is high
    static task automatic send_at(input tb_file_job job, input int unsigned tag, input int unsigned beat,
                                  input longint unsigned cycle, output longint unsigned accepted);
      logic [TUSER_W-1:0] user;
      bit ok;
      user = job.user[beat];
      user[TAG_W-1:0] = TAG_W'(tag);
      if (tb_clock::cycle >= cycle) tb_error($sformatf("timing: edge %0d already passed", cycle));
      while (tb_clock::cycle + 1 < cycle) @(tb_clock::tick);
      tb_stream::present(job.data[beat], user, job.last[beat]);
      tb_stream::wait_accept(0, ok);
      accepted = tb_clock::cycle;
    endtask

    static task automatic wait_until(input longint unsigned cycle);
      while (tb_clock::cycle < cycle) @(tb_clock::tick);
    endtask
  endclass

endpackage
