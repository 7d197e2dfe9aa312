package tb_tests_dem_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;
  import tb_sliding_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_osd_pkg::tb_tests_osd;
  import tb_tests_sliding_pkg::tb_tests_sliding;
  import tb_tests_erasure_pkg::tb_tests_erasure;
  import tb_tests_erasure_pkg::frame_kind_e;
  import tb_tests_erasure_pkg::FRAME_ZERO;
  import tb_tests_erasure_pkg::FRAME_STUCK;
  import tb_tests_erasure_pkg::FRAME_SOLVED;
  import tb_tests_erasure_pkg::flag_fill_e;
  import tb_tests_erasure_pkg::FLAGS_RANDOM;

  localparam logic [31:0] DEM_CMD_COMMIT = 32'h1;
  localparam logic [31:0] DEM_CMD_FLUSH = 32'h2;
  localparam logic [31:0] DEM_CMD_SNAPSHOT = 32'h4;
  localparam logic [31:0] DEM_CMD_CLEAR = 32'h8;
  localparam logic [31:0] DEM_IRQ_ALL = 32'h3F;
  localparam logic [31:0] DEM_IRQ_FRAME = 32'h4;
  localparam logic [31:0] DEM_IRQ_OVERRUN = 32'h20;
  localparam int unsigned DEM_LATENCY_LIMIT = 448;
  localparam int unsigned DEM_JOB_PERIOD = 512;
  localparam int unsigned DEM_ROUND_PERIOD = 64;
  localparam int unsigned DEM_DEADLINE_MAX = 4095;

  // the DEM word adds two cycles to J(b) and one to O(b)
  localparam int unsigned DEM_JOB_EXTRA = 2;
  localparam int unsigned DEM_OSD_EXTRA = 1;

  localparam int unsigned PERM_MASK_WORD = 1;
  localparam int unsigned PERM_SETTING_WORD = 3;
  localparam int unsigned PERM_SETTING_WORDS_MAX = 11;
  localparam int unsigned PERM_WORDS = 16;
  localparam int unsigned DEM_LLR_WORDS = (Z_MAX + 3) / 4;
  localparam int unsigned DEM_SUPPORT_HALVES = (Z_MAX + 31) / 32;
  localparam int unsigned DEM_NX_MAX = (1 << NX_W) - 1;

  function automatic logic [APB_ADDR_W-1:0] perm_addr(input int unsigned row, input int unsigned slot,
                                                      input int unsigned word);
    return APB_ADDR_W'(REG_CFG_PERM_BASE + 128 * row + 64 * slot + 4 * word);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] dem_llr_addr(input int unsigned word);
    return APB_ADDR_W'(REG_CFG_LLR_DEM + 4 * word);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] dem_support_addr(input int unsigned logical, input int unsigned half);
    return APB_ADDR_W'(REG_CFG_SUPPORT_DEM + 8 * logical + 4 * half);
  endfunction

  // bits of a 64-bit lane word that a 32-bit register half holds
  function automatic logic [31:0] half_of(input logic [63:0] lanes, input int unsigned half);
    return (half == 0) ? lanes[31:0] : lanes[63:32];
  endfunction

  // DEM fields of one bank
  class tb_dem;
    int unsigned nx = 0;
    int prior = 0;
    bit source_enable = 1'b0;
    int unsigned source_word = 0;
    logic [63:0] commit_mask = '0;
    bit enable[MB_MAX][PERM_SLOTS];
    logic [PERM_SETTING_W-1:0] setting[MB_MAX][PERM_SLOTS];
    logic [63:0] mask[MB_MAX][PERM_SLOTS];

    function new();
      clear_slots();
    endfunction

    function void clear_slots();
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          enable[row][slot] = 1'b0;
          setting[row][slot] = '0;
          mask[row][slot] = '0;
        end
      end
    endfunction

    function tb_dem copy();
      tb_dem other;
      other = new();
      other.nx = nx;
      other.prior = prior;
      other.source_enable = source_enable;
      other.source_word = source_word;
      other.commit_mask = commit_mask;
      other.enable = enable;
      other.setting = setting;
      other.mask = mask;
      return other;
    endfunction

    // forward network with input lane j carrying DEM column j, giving the column that reaches each check lane
    function void permutation(input int unsigned row, input int unsigned slot, output int unsigned source[BENES_N]);
      int unsigned lanes[BENES_N];
      int unsigned distance;
      int unsigned low;
      int unsigned high;
      int unsigned held;
      for (int lane = 0; lane < BENES_N; lane++) lanes[lane] = lane;
      for (int stage = 0; stage < BENES_STAGES; stage++) begin
        distance = (stage < int'(2 * BENES_LOG) - 2 - stage) ? stage : int'(2 * BENES_LOG) - 2 - stage;
        for (int index = 0; index < BENES_N / 2; index++) begin
          if (setting[row][slot][stage*(BENES_N/2)+index]) begin
            low = ((index >> distance) << (distance + 1)) | (index & ((1 << distance) - 1));
            high = low + (1 << distance);
            held = lanes[low];
            lanes[low] = lanes[high];
            lanes[high] = held;
          end
        end
      end
      source = lanes;
    endfunction

    function logic [PERM_SETTING_W-1:0] random_setting();
      logic [PERM_SETTING_W-1:0] value;
      for (int index = 0; index < PERM_SETTING_W; index++) value[index] = rand32() & 1;
      return value;
    endfunction

    // a random setting on switches 0 and 1 of the first two stages and of the last one, which keeps lanes 0 to 3
    // among themselves and on four lanes is every switch of the network
    function logic [PERM_SETTING_W-1:0] low_setting();
      logic [PERM_SETTING_W-1:0] value;
      int unsigned stages[3];
      value = '0;
      stages = '{0, 1, BENES_STAGES - 1};
      foreach (stages[index]) begin
        for (int position = 0; position < 2; position++)
          value[stages[index]*(BENES_N/2)+position] = rand32() & 1;
      end
      return value;
    endfunction

    // codes of at most four lanes keep their DEM columns below four in a larger network too
    function logic [PERM_SETTING_W-1:0] code_setting(input tb_code code);
      return (code.z <= 4) ? low_setting() : random_setting();
    endfunction

    // random settings on both slots of every block-row below MB, with lanes taken while every DEM column keeps
    // at most COL_WEIGHT_MAX edges, and block-row copy_row a copy of the row before it
    function void random_slots(input tb_code code, input int unsigned columns, input int unsigned percent,
                               input int copy_row);
      int unsigned weight[BENES_N];
      int unsigned source[PERM_SLOTS][BENES_N];
      int unsigned column;
      int unsigned extra;
      nx = columns;
      clear_slots();
      for (int lane = 0; lane < BENES_N; lane++) weight[lane] = 0;
      for (int row = 0; row < int'(code.mb); row++) begin
        if (row == copy_row) begin
          for (int slot = 0; slot < PERM_SLOTS; slot++) begin
            enable[row][slot] = enable[row-1][slot];
            setting[row][slot] = setting[row-1][slot];
            mask[row][slot] = mask[row-1][slot];
          end
          continue;
        end
        extra = (row + 1 == copy_row) ? 2 : 1;
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          enable[row][slot] = 1'b1;
          setting[row][slot] = code_setting(code);
          permutation(row, slot, source[slot]);
          for (int lane = 0; lane < int'(code.z); lane++) begin
            column = source[slot][lane];
            if (column >= nx || rand_range(0, 99) >= percent) continue;
            if (weight[column] + extra > COL_WEIGHT_MAX) continue;
            if (slot == 1 && mask[row][0][lane] && source[0][lane] == column) continue;
            mask[row][slot][lane] = 1'b1;
            weight[column] += extra;
          end
        end
      end
    endfunction

    // DEM columns with an edge in the block-rows below rows, the least mask that commit rule 13 takes
    function logic [63:0] committed(input tb_code code, input int unsigned rows);
      logic [63:0] columns;
      int unsigned source[BENES_N];
      columns = '0;
      for (int row = 0; row < int'(rows) && row < int'(code.mb); row++) begin
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          if (!enable[row][slot]) continue;
          permutation(row, slot, source);
          for (int lane = 0; lane < int'(code.z); lane++) begin
            if (mask[row][slot][lane] && source[lane] < nx) columns[source[lane]] = 1'b1;
          end
        end
      end
      return columns;
    endfunction

    // syndrome of DEM column j through the slots, whatever NX holds
    function void add_column(input tb_code code, input int unsigned column, inout logic [63:0] detector[8]);
      int unsigned source[BENES_N];
      for (int row = 0; row < int'(code.mb) && row < 8; row++) begin
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          if (!enable[row][slot]) continue;
          permutation(row, slot, source);
          for (int lane = 0; lane < int'(code.z); lane++) begin
            if (mask[row][slot][lane] && source[lane] == column) detector[row][lane] ^= 1'b1;
          end
        end
      end
    endfunction

    function int unsigned erased(input tb_code code, input logic [63:0] flags[$]);
      if (code.flag_beats == 0 || nx == 0 || !source_enable || source_word >= flags.size()) return 0;
      return $countones(flags[source_word] & lane_mask(nx));
    endfunction

    function logic [31:0] source_value();
      return 32'(source_enable) | (32'(source_word) << 8);
    endfunction

    function logic [31:0] setting_word(input int unsigned row, input int unsigned slot, input int unsigned word);
      logic [32*PERM_SETTING_WORDS_MAX-1:0] wide;
      wide = '0;
      wide[PERM_SETTING_W-1:0] = setting[row][slot];
      return wide[32*word+:32];
    endfunction
  endclass

  class tb_tests_dem;

    static function bit full_size_build();
      return MB_MAX >= 8 && NB_MAX >= 24 && Z_MAX >= 64 && SLOTS >= 12 && K_MAX >= 32;
    endfunction

    // bounds

    static function int unsigned job_bound(input tb_code code, input tb_dem dem);
      return code.job_cycles() + ((dem.nx > 0) ? DEM_JOB_EXTRA : 0);
    endfunction

    static function int unsigned osd_bound(input tb_code code, input tb_dem dem);
      return code.osd_cycles() + ((dem.nx > 0) ? DEM_OSD_EXTRA : 0);
    endfunction

    static function int unsigned osd_job_bound(input tb_code code, input tb_dem dem);
      return job_bound(code, dem) + (code.osd_enable ? osd_bound(code, dem) : 0);
    endfunction

    // codes

    // slot positions of the permutation slots hold no circulant
    static function void drop_positions(input tb_code code);
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = PERM_FIRST_SLOT; slot < SLOTS; slot++) begin
          code.slot_valid[row][slot] = 1'b0;
          code.slot_col[row][slot] = 0;
          code.slot_shift[row][slot] = 0;
        end
      end
    endfunction

    // MB 2, NB 2, Z 2 and every prior 0, so that no check has a single edge and belief propagation never
    // converges on a nonzero syndrome. The two rows reach each DEM column at different lanes, so an error on a
    // DEM column is solved only by a bank with the DEM columns. Every column sum still has an even number of
    // differing bits in block-rows 0 and 1, so a job whose rows differ by one bit is never solved.
    static function void small_codes(input int unsigned k, output tb_code code, output tb_dem dem);
      bit swap;
      code = new();
      code.mb = 2;
      code.nb = 2;
      code.z = 2;
      code.rounds = 1;
      code.beats_per_round = 2;
      code.iter_cap = 8;
      code.clear_slots();
      for (int row = 0; row < 2; row++) begin
        for (int slot = 0; slot < 2; slot++) begin
          code.slot_valid[row][slot] = 1'b1;
          code.slot_col[row][slot] = slot;
          code.slot_shift[row][slot] = 1 - slot;
        end
      end
      code = tb_tests_osd::osd_code(code, k, 4);

      // stage 0, switch 0 exchanges lanes 0 and 1
      dem = new();
      dem.nx = 2;
      dem.prior = 0;
      swap = rand32() & 1;
      for (int row = 0; row < 2; row++) begin
        dem.enable[row][0] = 1'b1;
        dem.enable[row][1] = 1'b1;
        dem.mask[row][0] = lane_mask(code.z);
        dem.setting[row][0][0] = swap ^ (row == 1);
      end
    endfunction

    // full size, block-rows 0 and 1 equal with their permutation slots, NX 64
    static function void full_codes(input int unsigned rounds, output tb_code code, output tb_dem dem);
      code = tb_tests_osd::osd_code(full_code(rounds), 32, 4);
      drop_positions(code);
      dem = new();
      dem.random_slots(code, Z_MAX, 30, 1);
      dem.prior = 0;
    endfunction

    // sliding codes keep their two equal block-rows equal in the permutation slots too
    static function void sliding_dem(input tb_sliding_code code, input int unsigned columns, input int unsigned percent,
                                     output tb_dem dem);
      drop_positions(code);
      code.commit_mask = code.committed_columns();
      dem = new();
      dem.random_slots(code, columns, percent, (code.stuck_row >= 0) ? code.stuck_row + 1 : -1);
      dem.prior = code.prior;
      dem.commit_mask = dem.committed(code, code.commit_rounds * code.beats_per_round);
    endfunction

    // full size, W 8, BPR 1, block-rows 4 and 5 equal, new rows of every window for C up to 4
    static function tb_sliding_code sliding_late_code(input int unsigned commit_rounds, input int unsigned iter_cap);
      tb_sliding_code code;
      code = sliding_full_code(commit_rounds, iter_cap);
      for (int row = 0; row < 8; row++) begin
        for (int slot = 0; slot < 12; slot++) begin
          code.slot_valid[row][slot] = 1'b1;
          code.slot_col[row][slot] = (3 * ((row == 5) ? 4 : row) + slot) % 24;
          code.slot_shift[row][slot] = (7 * ((row == 5) ? 4 : row) + 13 * slot + 5) % 64;
        end
      end
      code.stuck_row = 4;
      code.commit_mask = code.committed_columns();
      return code;
    endfunction

    // configuration

    static task automatic program_dem(input tb_dem dem);
      tb_lib::write_reg(REG_CFG_DEM, 32'(dem.nx));
      tb_lib::write_reg(REG_CFG_DEM_SOURCE, dem.source_value());
      tb_lib::write_reg(REG_CFG_DEM_COMMIT_MASK, dem.commit_mask[31:0]);
      tb_lib::write_reg(APB_ADDR_W'(REG_CFG_DEM_COMMIT_MASK + 4), dem.commit_mask[63:32]);
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = 0; slot < PERM_SLOTS; slot++) begin
          tb_lib::write_reg(perm_addr(row, slot, 0), 32'(dem.enable[row][slot]));
          for (int half = 0; half < 2; half++)
            tb_lib::write_reg(perm_addr(row, slot, PERM_MASK_WORD + half), half_of(dem.mask[row][slot], half));
          for (int word = 0; word < PERM_SETTING_WORDS; word++)
            tb_lib::write_reg(perm_addr(row, slot, PERM_SETTING_WORD + word), dem.setting_word(row, slot, word));
        end
      end
    endtask

    static task automatic program_dem_tables(input tb_dem dem);
      for (int word = 0; word < DEM_LLR_WORDS; word++) tb_lib::write_reg(dem_llr_addr(word), {4{8'(dem.prior)}});
      for (int logical = 0; logical < LOGICALS; logical++) begin
        for (int half = 0; half < DEM_SUPPORT_HALVES; half++) tb_lib::write_reg(dem_support_addr(logical, half), 32'h0);
      end
    endtask

    static task automatic load(input tb_code code, input tb_dem dem);
      tb_lib::program_code(code);
      tb_lib::program_osd(code);
      tb_lib::program_erasure(code);
      program_dem(dem);
      program_dem_tables(dem);
    endtask

    static task automatic load_sliding(input tb_sliding_code code, input tb_dem dem);
      load(code, dem);
      tb_lib::write_reg(REG_CFG_SLIDING, code.sliding_word());
      tb_lib::write_reg(REG_CFG_COMMIT_MASK, code.commit_mask);
    endtask

    static task automatic clear_state();
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_lib::write_reg(REG_IRQ_STATUS, DEM_IRQ_ALL);
      tb_lib::write_reg(REG_CMD, DEM_CMD_CLEAR);
      tb_scoreboard_state::clear_received();
      tb_scoreboard_state::timeouts = 0;
      tb_latency_state::clear();
      tb_throughput_state::clear();
      tb_aggregator_state::clear_stats();
    endtask

    static task automatic start(input tb_code code, input tb_dem dem);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_tests_osd::fill_support(code, 1'b0);
      load(code, dem);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      clear_state();
    endtask

    static task automatic start_sliding(input tb_sliding_code code, input tb_dem dem);
      tb_sequencer_state::mode = READY_ALWAYS;
      tb_stream::gap_max = 0;
      tb_tests_osd::fill_support(code, 1'b0);
      load_sliding(code, dem);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
      clear_state();
    endtask

    // stimulus

    // a job with an error on DEM column j, solved by a bank with the DEM columns and OSD
    static function tb_job dem_error_job(input tb_code code, input tb_dem dem, input int unsigned column,
                                         input bit solved);
      tb_job job;
      logic [63:0] detector[8];
      logic [63:0] raw[8];
      logic [63:0] active;
      logic [15:0] outcome;
      job = new();
      job.tag = tb_tests_osd::tag & 8'hFF;
      tb_tests_osd::tag++;
      job.kind = JOB_STUCK;
      outcome = 16'(rand32()) & ~16'(code.check_mask);
      job.outcome = outcome;
      job.beats = code.beats();
      active = lane_mask(code.z);
      for (int k = 0; k < 8; k++) detector[k] = '0;
      dem.add_column(code, column, detector);
      for (int k = 0; k < int'(job.beats); k++) begin
        raw[k] = detector[k];
        if (k >= int'(code.beats_per_round)) raw[k] ^= raw[k-code.beats_per_round];
        job.data[k] = (raw[k] & active) | (rand64() & ~active);
        job.user[k] = {16'(rand32()), 3'((k / code.beats_per_round) % 8), 8'(job.tag)};
        job.last[k] = (k == job.beats - 1);
      end
      job.user[job.beats-1][TUSER_W-1:TAG_W+ROUND_W] = outcome;
      job.expected = tb_tests_osd::osd_beat(code, job.tag, outcome, solved);
      job.expected_mask = BEAT_ALL;
      return job;
    endfunction

    // one job of the small codes under a bank with nx DEM columns: 0 zero syndrome, 1 error on a circulant
    // candidate, 2 error on a DEM column, 3 never solved
    static function tb_job small_job(input tb_code code, input tb_dem dem, input int unsigned bank_nx,
                                     input int unsigned kind);
      case (kind)
        0: return tb_tests_osd::zero_job(code);
        1: return tb_tests_osd::solved_job(code, rand_range(0, tb_tests_osd::candidates(code) - 1));
        2: return dem_error_job(code, dem, rand_range(0, 1), bank_nx > 0);
        default: return tb_tests_osd::failed_job(code);
      endcase
    endfunction

    // a flagged job whose DEM columns are erased through the DEM source as well
    static function tb_job flag_job(input tb_code code, input tb_dem dem, input frame_kind_e kind,
                                    input flag_fill_e fill);
      logic [63:0] flags[$];
      tb_tests_erasure::make_flags(code, fill, flags);
      return flagged_job(code, dem, kind, flags);
    endfunction

    static function tb_job flagged_job(input tb_code code, input tb_dem dem, input frame_kind_e kind,
                                       input logic [63:0] flags[$]);
      tb_job job;
      decision_beat_t beat;
      int unsigned extra;
      int unsigned total;
      job = tb_tests_erasure::flag_job(code, kind,
                                       (kind == FRAME_SOLVED) ? rand_range(0, tb_tests_osd::candidates(code) - 1) : 0,
                                       flags, 16'(rand32()) & ~16'(code.check_mask));
      extra = dem.erased(code, flags);
      if (extra == 0) return job;
      total = tb_tests_erasure::count_of[job.tag] + extra;
      if (total > ERASED_MAX) total = ERASED_MAX;
      tb_tests_erasure::count_of[job.tag] = total;
      beat = job.expected;
      if (kind == FRAME_ZERO) beat.iterations = 1;
      beat.erased = 1'b1;
      if (total > code.erasure_limit) beat.accept = 1'b0;
      job.expected = beat;
      return job;
    endfunction

    // measurement

    static task automatic single_run(input string label, input tb_job job, output int unsigned latency);
      int unsigned count;
      bit ok;
      count = tb_scoreboard_state::received.size();
      tb_latency_state::clear();
      tb_lib::expect_job(job);
      tb_lib::send_job(job, 0, ok);
      tb_lib::drain(5000);
      latency = 0;
      if (tb_scoreboard_state::received.size() != count + 1 || tb_latency_state::measured != 1) begin
        tb_error($sformatf("%s: no single decision for tag %0d", label, job.tag));
        return;
      end
      latency = tb_latency_state::latency[0];
    endtask

    static task automatic check_latency(input string label, input int unsigned count, input int unsigned bound,
                                        output int unsigned worst);
      worst = 0;
      if (tb_latency_state::measured != count)
        tb_error($sformatf("%s: %0d of %0d decisions measured", label, tb_latency_state::measured, count));
      foreach (tb_latency_state::latency[index]) begin
        if (tb_latency_state::latency[index] > DEM_LATENCY_LIMIT)
          tb_error($sformatf("%s: decision %0d after %0d cycles, limit %0d", label, index,
                             tb_latency_state::latency[index], DEM_LATENCY_LIMIT));
        if (tb_latency_state::latency[index] > bound)
          tb_error($sformatf("%s: decision %0d after %0d cycles, above the bound %0d", label, index,
                             tb_latency_state::latency[index], bound));
        if (tb_latency_state::latency[index] > worst) worst = tb_latency_state::latency[index];
      end
      if (tb_scoreboard_state::timeouts != 0)
        tb_error($sformatf("%s: %0d timeouts", label, tb_scoreboard_state::timeouts));
    endtask

    static function int unsigned unconverged_decisions();
      decision_beat_t beat;
      int unsigned count;
      count = 0;
      foreach (tb_scoreboard_state::received[index]) begin
        beat = tb_scoreboard_state::received[index];
        if (beat.status == STATUS_DECODED && !beat.converged) count++;
      end
      return count;
    endfunction

    static task automatic expect_difference(input string label, input string what, input int unsigned first,
                                            input int unsigned second, input int expected);
      if (int'(first) - int'(second) != expected)
        tb_error($sformatf("%s: %s, %0d against %0d cycles, %0d apart, expected %0d", label, what, first, second,
                           int'(first) - int'(second), expected));
    endtask

    // full-size latency

    static task automatic test_latency();
      tb_code code;
      tb_dem dem;
      tb_job job;
      logic [63:0] flags[$];
      int unsigned erased;
      int unsigned latency[4];
      int unsigned worst;
      longint unsigned first;
      string label;
      bit ok;

      if (!full_size_build()) begin
        tb_error("dem latency: needs the full-size build");
        return;
      end
      full_codes(8, code, dem);
      code = tb_tests_erasure::flag_code(code, 3, 0);
      dem.source_enable = 1'b1;
      dem.source_word = 7;
      start(code, dem);

      // the same kind of unconverged job on an idle decoder, with and without DEM columns and OSD
      label = "dem latency, idle decoder";
      for (int variant = 0; variant < 4; variant++) begin
        code.osd_enable = (variant % 2 == 0);
        dem.nx = (variant < 2) ? Z_MAX : 0;
        tb_lib::program_osd(code);
        tb_lib::write_reg(REG_CFG_DEM, 32'(dem.nx));
        tb_lib::commit(1'b0);
        job = flag_job(code, dem, FRAME_STUCK, FLAGS_RANDOM);
        single_run(label, job, latency[variant]);
        tb_info($sformatf("%s: NX %0d, OSD %0d, latency %0d (J(b) %0d, O(b) %0d)", label, dem.nx, code.osd_enable,
                          latency[variant], job_bound(code, dem), osd_bound(code, dem)));
        if (latency[variant] > osd_job_bound(code, dem))
          tb_error($sformatf("%s: NX %0d, OSD %0d, latency %0d above its bound %0d", label, dem.nx, code.osd_enable,
                             latency[variant], osd_job_bound(code, dem)));
      end
      code.osd_enable = 1'b1;
      dem.nx = Z_MAX;
      tb_lib::program_osd(code);
      tb_lib::write_reg(REG_CFG_DEM, 32'(dem.nx));
      expect_difference(label, "O(b) with DEM columns, OSD on against off", latency[0], latency[1],
                        osd_bound(code, dem));
      expect_difference(label, "J(b) with and without DEM columns, OSD off", latency[1], latency[3], DEM_JOB_EXTRA);
      expect_difference(label, "J_OSD(b) with and without DEM columns", latency[0], latency[2],
                        DEM_JOB_EXTRA + DEM_OSD_EXTRA);
      if (job_bound(code, dem) != 342 || osd_bound(code, dem) != 81 || osd_job_bound(code, dem) != 423)
        tb_error($sformatf("%s: bounds J(b) %0d, O(b) %0d, J_OSD(b) %0d, expected 342, 81 and 423", label,
                           job_bound(code, dem), osd_bound(code, dem), osd_job_bound(code, dem)));

      // erased DEM columns count toward the limit, with three lanes flagged in the DEM source word, which one
      // block-column shares
      label = "dem latency, erased DEM columns and the limit";
      flags.delete();
      for (int word = 0; word < int'(code.rounds * code.flag_beats); word++) flags.push_back(64'h0);
      while ($countones(flags[dem.source_word]) < 3) flags[dem.source_word][rand_range(0, code.z - 1)] = 1'b1;
      erased = dem.erased(code, flags);
      for (int column = 0; column < int'(code.nb); column++) begin
        if (code.source_enable[column] && code.source_word[column] == dem.source_word) erased += 3;
      end
      for (int step = -1; step <= 0; step++) begin
        code.erasure_limit = erased + step;
        tb_lib::program_erasure(code);
        tb_lib::commit(1'b0);
        job = flagged_job(code, dem, FRAME_ZERO, flags);
        single_run(label, job, latency[0]);
        tb_info($sformatf("%s: %0d columns erased, limit %0d, %s", label, erased, code.erasure_limit,
                          beat_text(job.expected)));
      end
      code.erasure_limit = ERASED_MAX;

      // with the circulant sources off, the erased DEM columns alone keep the job from iteration zero
      label = "dem latency, erased DEM columns alone";
      for (int column = 0; column < int'(code.nb); column++) code.source_enable[column] = 1'b0;
      tb_lib::program_erasure(code);
      tb_lib::commit(1'b0);
      job = flagged_job(code, dem, FRAME_ZERO, flags);
      single_run(label, job, latency[0]);
      tb_info($sformatf("%s: %0d DEM columns erased, %s", label, dem.erased(code, flags), beat_text(job.expected)));
      tb_tests_erasure::spread_sources(code);
      tb_lib::program_erasure(code);

      // solved and failed erased jobs in turn, one every 512 cycles
      tb_lib::commit(1'b0);
      clear_state();
      first = tb_aggregator_state::cycle;
      for (int index = 0; index < 6; index++) begin
        job = flag_job(code, dem, (index % 2 == 0) ? FRAME_SOLVED : FRAME_STUCK, FLAGS_RANDOM);
        tb_lib::expect_job(job);
        tb_lib::send_job(job, 0, ok);
        while (tb_aggregator_state::cycle < first + (index + 1) * DEM_JOB_PERIOD) @(tb_clock::tick);
      end
      tb_lib::drain(5000);
      label = "dem latency, BPR 1, FB 3, NX 64";
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("%s: the aggregator stalled for %0d cycles", label, tb_throughput_state::stall_cycles));
      check_latency(label, 6, osd_job_bound(code, dem), worst);
      tb_tests_erasure::check_counters(label, unconverged_decisions(), code.check_mask);
      tb_info($sformatf("%s: worst %0d cycles over %0d jobs of %0d beats (limit %0d, J(b) %0d, O(b) %0d, J_OSD(b) %0d)",
                        label, worst, tb_latency_state::measured, code.beats(), DEM_LATENCY_LIMIT, job_bound(code, dem),
                        osd_bound(code, dem), osd_job_bound(code, dem)));
    endtask

    // eight rounds of one beat, one beat every 64 cycles
    static task automatic test_period();
      tb_code code;
      tb_dem dem;
      tb_job job;
      int unsigned jobs;
      int unsigned worst;
      longint unsigned first;
      bit ok;

      if (!full_size_build()) begin
        tb_error("dem period: needs the full-size build");
        return;
      end
      full_codes(8, code, dem);
      start(code, dem);
      jobs = 6;
      first = tb_aggregator_state::cycle + 2;
      for (int index = 0; index < int'(jobs); index++) begin
        job = (index % 2 == 0) ? tb_tests_osd::solved_job(code, 5 * index + 1) : tb_tests_osd::failed_job(code);
        tb_lib::expect_job(job);
        for (int beat = 0; beat < 8; beat++) begin
          while (tb_aggregator_state::cycle < first + (index * 8 + beat) * DEM_ROUND_PERIOD) @(tb_clock::tick);
          tb_stream::present(job.data[beat], job.user[beat], job.last[beat]);
          tb_stream::wait_accept(0, ok);
        end
      end
      tb_lib::drain(5000);
      tb_throughput_state::report();
      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("dem period: the aggregator stalled for %0d cycles (worst beat %0d)",
                           tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      if (tb_throughput_state::jobs != jobs || tb_throughput_state::decisions != jobs)
        tb_error($sformatf("dem period: %0d jobs and %0d decisions, expected %0d", tb_throughput_state::jobs,
                           tb_throughput_state::decisions, jobs));
      if (tb_throughput_state::min_interval != DEM_JOB_PERIOD || tb_throughput_state::max_interval != DEM_JOB_PERIOD)
        tb_error($sformatf("dem period: last beats accepted %0d to %0d cycles apart, sent %0d apart",
                           tb_throughput_state::min_interval, tb_throughput_state::max_interval, DEM_JOB_PERIOD));
      check_latency("dem period", jobs, osd_job_bound(code, dem), worst);
      tb_tests_osd::check_counters("dem period", jobs, code.check_mask);
      tb_info($sformatf("dem period: one job every %0d cycles with NX %0d, worst latency %0d",
                        tb_throughput_state::max_interval, dem.nx, worst));
    endtask

    // sliding mode at full size

    // one round of one beat every 64 cycles; returns the cycles of the window-ending beats
    static task automatic send_rounds(input tb_attempt attempts[$], output longint unsigned ends[$]);
      longint unsigned first;
      int unsigned index;
      bit ok;
      ends.delete();
      first = tb_aggregator_state::cycle + 2;
      index = 0;
      foreach (attempts[number]) begin
        for (int k = 0; k < int'(attempts[number].beats); k++) begin
          while (tb_aggregator_state::cycle < first + index * DEM_ROUND_PERIOD) @(tb_clock::tick);
          tb_stream::present(attempts[number].data[k], attempts[number].user[k], attempts[number].last[k]);
          tb_stream::wait_accept(0, ok);
          if (attempts[number].ends_window(k)) ends.push_back(tb_clock::cycle);
          index++;
        end
      end
    endtask

    static task automatic test_sliding_latency();
      tb_sliding_code code;
      tb_dem dem;
      tb_attempt attempts[$];
      longint unsigned ends[$];
      int unsigned middle[$];
      int unsigned windows;
      int unsigned worst;
      logic [63:0] mask;
      string label;

      if (!full_size_build()) begin
        tb_error("dem sliding latency: needs the full-size build");
        return;
      end
      label = "dem sliding latency";
      code = sliding_full_code(7, 32);
      code.prior = 0;
      code.osd_enable = 1'b1;
      code.osd_accept = 1'b1;
      code.osd_k = 32;
      code.osd_order = 4;
      sliding_dem(code, Z_MAX, 30, dem);
      start_sliding(code, dem);

      // every window keeps block-rows 2 and 3 apart, so OSD runs and fails in each
      mask = with_osd(decision_mask(1'b1), 1'b1);
      middle = '{0, 1, 3, 2, 4};
      windows = 0;
      foreach (middle[number]) begin
        attempts.push_back(tb_slide::new_attempt(code, tb_tests_osd::tag, ATTEMPT_STUCK, middle[number],
                                                 16'(rand32())));
        tb_tests_osd::tag++;
        tb_expect::expect_beat(attempts[number].expected, mask);
        windows += middle[number] + 1;
      end
      send_rounds(attempts, ends);
      tb_lib::drain(5000);

      if (tb_throughput_state::stall_cycles != 0)
        tb_error($sformatf("%s: the aggregator stalled for %0d cycles (worst beat %0d)", label,
                           tb_throughput_state::stall_cycles, tb_aggregator_state::max_beat_stall));
      check_latency(label, attempts.size(), osd_job_bound(code, dem), worst);
      tb_lib::cycles(4);
      tb_slide::check_window_counters(label, windows, 0);
      tb_lib::check_reg(REG_STAT_OSD_RUNS, 32'(windows), '1);
      tb_lib::check_reg(REG_STAT_OSD_SOLVED, 32'h0, '1);
      tb_lib::check_reg(REG_IRQ_STATUS, 32'h0, DEM_IRQ_ALL & ~32'h1);
      tb_info($sformatf("%s: worst %0d cycles over %0d attempts, %0d windows (limit %0d, J_OSD(b) %0d, T_OSD(b) %0d)",
                        label, worst, attempts.size(), windows, DEM_LATENCY_LIMIT, osd_job_bound(code, dem),
                        code.window_cycles() + DEM_JOB_EXTRA + osd_bound(code, dem)));
    endtask

    // C 4 at one round every 64 cycles, where T(b) = 98 + 8 cap with DEM columns. Cap 19 fits the window
    // period of 256 cycles, so no window may overrun. Cap 20 breaks the arrival rule, but T(b) is only a bound,
    // so the run then checks that nothing is lost and that every overrun counts once.
    static task automatic cap_run(input int unsigned cap, input bit rule_kept, input bit at_window_time,
                                  output int unsigned counted);
      tb_sliding_code code;
      tb_dem dem;
      tb_attempt attempts[$];
      longint unsigned ends[$];
      int unsigned middle[$];
      int unsigned windows;
      int unsigned later_windows;
      int unsigned worst;
      logic [31:0] value;
      string label;

      code = sliding_late_code(4, cap);
      code.prior = 0;
      code.deadline = DEM_DEADLINE_MAX;
      sliding_dem(code, Z_MAX, 30, dem);
      label = $sformatf("dem sliding cap %0d, C 4, T(b) %0d, %s", cap, code.window_cycles() + DEM_JOB_EXTRA,
                        at_window_time ? "window-ending beats T(b) apart" : "one round every 64 cycles");
      start_sliding(code, dem);
      tb_lib::write_reg(REG_IRQ_ENABLE, DEM_IRQ_OVERRUN);
      middle = '{1, 3, 2};
      windows = 0;
      later_windows = 0;
      worst = 0;
      foreach (middle[number]) begin
        attempts.push_back(tb_slide::new_attempt(code, tb_tests_osd::tag, ATTEMPT_STUCK, middle[number],
                                                 16'(rand32())));
        tb_tests_osd::tag++;
        tb_slide::expect_attempt(attempts[number]);
        windows += middle[number] + 1;
        later_windows += middle[number];
      end
      if (at_window_time) tb_tests_sliding::send_window_time(attempts, code.window_cycles() + DEM_JOB_EXTRA, ends);
      else send_rounds(attempts, ends);
      tb_lib::drain(5000);
      tb_lib::cycles(8);
      tb_lib::write_reg(REG_CMD, DEM_CMD_SNAPSHOT);
      tb_lib::check_reg(REG_STAT_WINDOWS, 32'(windows), '1);
      tb_lib::read_reg(REG_STAT_OVERRUNS, value);
      counted = value;
      if (rule_kept && counted != 0) tb_error($sformatf("%s: %0d overruns, expected none", label, counted));
      if (counted > later_windows)
        tb_error($sformatf("%s: %0d overruns, more than the %0d windows after the first", label, counted,
                           later_windows));
      tb_lib::read_reg(REG_IRQ_STATUS, value);
      if (value[5] !== (counted != 0))
        tb_error($sformatf("%s: IRQ_STATUS.overrun %0d with %0d overruns", label, value[5], counted));
      if (tb_probe::dut.irq !== (counted != 0))
        tb_error($sformatf("%s: irq_o %0d with %0d overruns and the overrun interrupt enabled", label,
                           tb_probe::dut.irq, counted));
      tb_slide::check_counter(label, 0, attempts.size());
      tb_slide::check_counter(label, 4, 0);
      if (rule_kept) begin
        check_latency(label, attempts.size(), job_bound(code, dem), worst);
      end else begin
        foreach (tb_latency_state::latency[index]) begin
          if (tb_latency_state::latency[index] > worst) worst = tb_latency_state::latency[index];
        end
      end
      tb_info($sformatf("%s: %0d windows, %0d overruns, worst latency %0d (J(b) %0d)", label, windows, counted, worst,
                        job_bound(code, dem)));
      tb_lib::write_reg(REG_IRQ_ENABLE, 32'h0);
    endtask

    static task automatic test_sliding_cap();
      int unsigned counted;
      if (!full_size_build()) begin
        tb_error("dem sliding cap: needs the full-size build");
        return;
      end
      cap_run(19, 1'b1, 1'b0, counted);
      if (error_count != 0) return;
      cap_run(20, 1'b0, 1'b0, counted);
      if (counted == 0)
        tb_info("dem sliding cap: cap 20 breaks the arrival rule, yet every window finished within its 256 cycles");

      // cap 20 at its own window time keeps the arrival rule again
      cap_run(20, 1'b1, 1'b1, counted);
    endtask

    // expiry around J_OSD(b)

    // the first job under a bank with the given deadline, the second right behind it under a bank with the
    // largest deadline, sent once the commit check of 2 MB_MAX + 4 cycles with NX > 0 has passed
    static task automatic expiry_pair(input tb_job first, input tb_job second, input int unsigned deadline,
                                      output bit timed_out, output int unsigned latency);
      bit ok;
      bit error;
      int unsigned count;
      logic [31:0] value;
      decision_beat_t beat;

      tb_lib::write_reg(REG_CFG_DEADLINE, 32'(deadline));
      tb_lib::commit(1'b0);
      tb_latency_state::clear();
      count = tb_scoreboard_state::received.size();
      tb_expect::expect_either(first.expected, BEAT_ALL, first.timeout_beat(), BEAT_ALL);
      tb_lib::expect_job(second);
      tb_lib::send_job(first, 0, ok);
      tb_lib::write_reg(REG_CFG_DEADLINE, DEM_DEADLINE_MAX);
      tb_apb::write(REG_CMD, DEM_CMD_COMMIT, error);
      if (error) tb_error("dem osd expiry: commit refused");
      tb_lib::cycles(2 * MB_MAX + 6);
      tb_lib::send_job(second, 0, ok);
      tb_lib::drain(5000);
      tb_lib::wait_commit(value);

      timed_out = 1'b0;
      latency = 0;
      if (tb_scoreboard_state::received.size() != count + 2 || tb_latency_state::measured != 2) begin
        tb_error($sformatf("dem osd expiry: %0d decisions at deadline %0d, expected 2",
                           tb_scoreboard_state::received.size() - count, deadline));
        return;
      end
      beat = tb_scoreboard_state::received[count];
      timed_out = (beat.status == STATUS_TIMEOUT);
      latency = tb_latency_state::latency[0];
    endtask

    // deadlines from before OSD starts to its result, where every one below the first normal deadline times out
    // within 8 cycles of its expiry and every one from it on gives the result of the largest deadline
    static task automatic expiry_point(input string label, input tb_code code, input tb_dem dem,
                                       output int first_normal, output int unsigned latency);
      tb_job first;
      tb_job second;
      int unsigned low;
      int unsigned limit;
      bit outcome[int unsigned];
      int unsigned measured[int unsigned];

      start(code, dem);
      single_run(label, tb_tests_osd::solved_job(code, 2), latency);
      first_normal = -1;
      low = (latency > osd_bound(code, dem) + 24) ? latency - osd_bound(code, dem) - 24 : 0;
      for (int unsigned deadline = low; deadline <= latency; deadline++) begin
        first = (deadline % 2 == 0) ? tb_tests_osd::solved_job(code, 2 + deadline % 3) : tb_tests_osd::failed_job(code);
        second = tb_tests_osd::solved_job(code, deadline % 2);
        expiry_pair(first, second, deadline, outcome[deadline], measured[deadline]);
        if (error_count != 0) return;
        if (!outcome[deadline] && first_normal < 0) first_normal = deadline;
      end
      if (first_normal <= int'(low)) begin
        tb_error($sformatf("%s: NX %0d, no timeout below the first normal deadline %0d (swept from %0d)", label, dem.nx,
                           first_normal, low));
        return;
      end
      for (int unsigned deadline = low; deadline <= latency; deadline++) begin
        limit = latency - first_normal + deadline + 8;
        if (int'(deadline) >= first_normal && outcome[deadline])
          tb_error($sformatf("%s: NX %0d, timeout at deadline %0d after a normal result at %0d", label, dem.nx,
                             deadline, first_normal));
        if (!outcome[deadline] && measured[deadline] != latency)
          tb_error($sformatf("%s: NX %0d, normal result after %0d cycles at deadline %0d, %0d at the largest", label,
                             dem.nx, measured[deadline], deadline, latency));
        if (outcome[deadline] && measured[deadline] > limit)
          tb_error($sformatf("%s: NX %0d, timeout at deadline %0d decided after %0d cycles, limit %0d", label, dem.nx,
                             deadline, measured[deadline], limit));
      end
      tb_info($sformatf("%s: NX %0d, latency %0d, first normal deadline %0d, O(b) %0d", label, dem.nx, latency,
                        first_normal, osd_bound(code, dem)));
    endtask

    // deadline first_normal - 1 times out, first_normal gives the normal result, both for a solved and for
    // a failed frame
    static task automatic expiry_edge(input string label, input tb_code code, input tb_dem dem, input int first_normal);
      tb_job first;
      tb_job second;
      bit timed_out;
      int unsigned latency;
      for (int step = -1; step <= 0; step++) begin
        for (int kind = 0; kind < 2; kind++) begin
          first = (kind == 0) ? tb_tests_osd::solved_job(code, 3) : tb_tests_osd::failed_job(code);
          second = tb_tests_osd::zero_job(code);
          expiry_pair(first, second, first_normal + step, timed_out, latency);
          if (timed_out !== (step < 0))
            tb_error($sformatf("%s: deadline %0d, %0d from the first normal one, gave %s for a %s frame", label,
                               first_normal + step, step, timed_out ? "a timeout" : "the normal result",
                               (kind == 0) ? "solved" : "failed"));
        end
      end
    endtask

    static task automatic test_osd_expiry();
      tb_code code;
      tb_dem dem;
      tb_dem plain;
      int first_normal[2];
      int unsigned latency[2];
      int unsigned off_latency;
      bit timed_out;
      string label;

      // the code of osd_expiry, its block-rows 0 and 1 equal with their permutation slots
      label = "dem osd expiry";
      code = tb_tests_osd::small_osd_code(6);
      drop_positions(code);
      dem = new();
      dem.random_slots(code, code.z, 70, 1);
      plain = dem.copy();
      plain.nx = 0;
      expiry_point(label, code, plain, first_normal[1], latency[1]);
      if (error_count != 0) return;
      expiry_point(label, code, dem, first_normal[0], latency[0]);
      if (error_count != 0) return;
      expect_difference(label, "latency with and without DEM columns", latency[0], latency[1],
                        DEM_JOB_EXTRA + DEM_OSD_EXTRA);
      expect_difference(label, "first normal deadline with and without DEM columns", first_normal[0],
                        first_normal[1], DEM_JOB_EXTRA + DEM_OSD_EXTRA);
      expiry_edge(label, code, dem, first_normal[0]);
      tb_tests_osd::check_counters(label, unconverged_decisions(), code.check_mask);

      // OSD off on the same bank: the difference is O(b) with NB + 1
      code.osd_enable = 1'b0;
      tb_lib::program_osd(code);
      tb_lib::commit(1'b0);
      tb_tests_osd::single_run(tb_tests_osd::failed_job(code), off_latency, timed_out);
      expect_difference(label, "O(b) with DEM columns, OSD on against off", latency[0], off_latency,
                        osd_bound(code, dem));
      tb_info($sformatf("%s: O(b) %0d = 17 + NB + K + 2 ceil(K / 8), measured %0d", label, osd_bound(code, dem),
                        int'(latency[0]) - int'(off_latency)));
    endtask

    static task automatic run(input string name, output bit found);
      found = 1'b1;
      case (name)
        "dem_latency": test_latency();
        "dem_period": test_period();
        "dem_sliding_latency": test_sliding_latency();
        "dem_sliding_cap": test_sliding_cap();
        "dem_osd_expiry": test_osd_expiry();
        default: found = 1'b0;
      endcase
    endtask

  endclass

endpackage
