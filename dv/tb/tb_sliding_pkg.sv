package tb_sliding_pkg;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_lib_pkg::*;

  localparam int unsigned MAX_BEATS = 128;
  localparam logic [31:0] IRQ_OVERRUN = 32'h20;
  localparam logic [31:0] IRQ_FRAME_ERROR = 32'h4;

  typedef enum int {
    ATTEMPT_ZERO,
    ATTEMPT_STUCK,
    ATTEMPT_RANDOM
  } attempt_kind_e;

  // round n >= 1 carries ((n - 1) mod 7) + 1, so no later round can pass for round 0
  function automatic int unsigned round_index(input int unsigned round);
    return (round == 0) ? 0 : ((round - 1) % 7) + 1;
  endfunction

  // tag and status, and with iterations_known also accept, converged and iterations
  function automatic logic [63:0] decision_mask(input bit iterations_known);
    decision_beat_t mask;
    mask = '0;
    mask.reserved = '1;
    mask.tag = '1;
    mask.status = '1;
    if (iterations_known) begin
      mask.accept = 1'b1;
      mask.converged = 1'b1;
      mask.iterations = '1;
    end
    return mask;
  endfunction

  class tb_sliding_code extends tb_code;
    bit enable = 1'b1;
    int unsigned commit_rounds = 1;
    logic [31:0] commit_mask = '0;

    // first of two equal block-rows whose detector rows differ in every window, -1 for none
    int stuck_row = -1;

    function int unsigned window_cycles();
      return job_cycles() + mb + PIPE_DEPTH;
    endfunction

    function int unsigned new_beats();
      return commit_rounds * beats_per_round;
    endfunction

    function int unsigned attempt_beats(input int unsigned middle_windows);
      return mb + middle_windows * new_beats();
    endfunction

    function logic [31:0] sliding_word();
      return 32'(enable) | (32'(commit_rounds) << 4);
    endfunction

    // every block-column named by the committed block-rows, the least mask commit rule 8 takes
    function logic [31:0] committed_columns();
      logic [31:0] mask;
      mask = '0;
      for (int row = 0; row < int'(commit_rounds * beats_per_round) && row < int'(mb); row++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_valid[row][slot]) mask[slot_col[row][slot]] = 1'b1;
        end
      end
      return mask;
    endfunction
  endclass

  // full size with block-rows 2 and 3 equal: both are new rows of every window at W 8 and C 6
  function automatic tb_sliding_code sliding_full_code(input int unsigned commit_rounds,
                                                       input int unsigned iter_cap);
    tb_sliding_code code;
    int unsigned source;
    code = new();
    code.mb = 8;
    code.nb = 24;
    code.z = 64;
    code.rounds = 8;
    code.beats_per_round = 1;
    code.iter_cap = iter_cap;
    code.commit_rounds = commit_rounds;
    code.clear_slots();
    for (int row = 0; row < 8; row++) begin
      source = (row == 3) ? 2 : row;
      for (int slot = 0; slot < 12; slot++) begin
        code.slot_valid[row][slot] = 1'b1;
        code.slot_col[row][slot] = (3 * source + slot) % 24;
        code.slot_shift[row][slot] = (7 * source + 13 * slot + 5) % 64;
      end
    end
    code.stuck_row = 2;
    code.commit_mask = code.committed_columns();
    return code;
  endfunction

  // three block-rows of one beat, W 3, within the reduced build
  function automatic tb_sliding_code sliding_small_code(input int unsigned commit_rounds,
                                                        input int unsigned iter_cap);
    tb_sliding_code code;
    code = new();
    code.mb = 3;
    code.nb = 4;
    code.z = 4;
    code.rounds = 3;
    code.beats_per_round = 1;
    code.iter_cap = iter_cap;
    code.commit_rounds = commit_rounds;
    code.clear_slots();
    for (int row = 0; row < 3; row++) begin
      for (int slot = 0; slot < 4; slot++) begin
        code.slot_valid[row][slot] = 1'b1;
        code.slot_col[row][slot] = slot;
        code.slot_shift[row][slot] = (row == 2) ? (slot + 2) % 4 : (slot * 3 + 1) % 4;
      end
    end
    code.commit_mask = code.committed_columns();
    return code;
  endfunction

  // one attempt of W + k C rounds as the aggregator sends it
  class tb_attempt;
    int unsigned tag;
    attempt_kind_e kind;
    int unsigned windows;
    int unsigned beats;
    int unsigned mb;
    int unsigned new_beats;
    int unsigned beats_per_round;
    logic [15:0] outcome;
    logic [63:0] data[MAX_BEATS];
    logic [TUSER_W-1:0] user[MAX_BEATS];
    bit last[MAX_BEATS];
    logic [63:0] expected;
    logic [63:0] expected_mask;

    function void build(input tb_sliding_code code, input int unsigned attempt_tag, input attempt_kind_e attempt_kind,
                        input int unsigned middle_windows, input logic [15:0] attempt_outcome);
      logic [63:0] detector[MAX_BEATS];
      logic [63:0] raw[MAX_BEATS];
      logic [63:0] active;
      int unsigned row;
      bit accept;

      tag = attempt_tag & 8'hFF;
      kind = attempt_kind;
      outcome = attempt_outcome;
      windows = middle_windows + 1;
      mb = code.mb;
      new_beats = code.new_beats();
      beats_per_round = code.beats_per_round;
      beats = code.attempt_beats(middle_windows);
      active = lane_mask(code.z);
      if (beats > MAX_BEATS) begin
        tb_error($sformatf("attempt: %0d beats, at most %0d", beats, MAX_BEATS));
        beats = MAX_BEATS;
      end

      for (int k = 0; k < MAX_BEATS; k++) detector[k] = '0;
      if (kind != ATTEMPT_ZERO) begin
        for (int k = 0; k < beats; k++) detector[k] = rand64() & active;
      end
      if (kind == ATTEMPT_STUCK) begin
        if (code.stuck_row < int'((code.rounds - code.commit_rounds) * code.beats_per_round)
            || code.stuck_row + 1 >= int'(code.mb))
          tb_error($sformatf("attempt: block-row %0d is not a new row of every window", code.stuck_row));
        for (int window = 0; window < windows; window++) begin
          row = window * new_beats + code.stuck_row;
          detector[row] |= 64'd1;
          detector[row+1] = detector[row] ^ (64'd1 << rand_range(0, code.z - 1));
        end
      end

      for (int k = 0; k < beats; k++) begin
        raw[k] = detector[k];
        if (k >= beats_per_round) raw[k] ^= raw[k-beats_per_round];
        data[k] = (raw[k] & active) | (rand64() & ~active);
        user[k] = {16'(rand32()), 3'(round_index(k / beats_per_round)), 8'(tag)};
        last[k] = (k == beats - 1);
      end
      user[beats-1][TUSER_W-1:TAG_W+ROUND_W] = outcome;

      case (kind)
        ATTEMPT_ZERO: begin
          accept = ((outcome & code.check_mask[15:0]) == 0) && (CONF_FULL >= code.threshold);
          expected = make_beat(tag, accept, 1'b1, STATUS_DECODED, 0, CONF_FULL, 0, outcome);
          expected_mask = BEAT_ALL;
        end
        ATTEMPT_STUCK: begin
          expected = make_beat(tag, 1'b0, 1'b0, STATUS_DECODED, code.iter_cap, 0, 0, 0);
          expected_mask = decision_mask(1'b1);
        end
        default: begin
          expected = make_beat(tag, 1'b0, 1'b0, STATUS_DECODED, 0, 0, 0, 0);
          expected_mask = decision_mask(1'b0);
        end
      endcase
    endfunction

    function bit ends_window(input int unsigned beat);
      if (beat + 1 < mb) return 1'b0;
      return ((beat + 1 - mb) % new_beats) == 0;
    endfunction

    function int unsigned window_of(input int unsigned beat);
      if (beat < mb) return 0;
      return (beat - mb) / new_beats + 1;
    endfunction

    // last beat of window j
    function int unsigned window_end(input int unsigned window);
      return mb - 1 + window * new_beats;
    endfunction

    function int unsigned round_of(input int unsigned beat);
      return beat / beats_per_round;
    endfunction

    function logic [63:0] frame_error_beat(input logic [15:0] corrected);
      return make_beat(tag, 1'b0, 1'b0, STATUS_FRAME_ERROR, 0, 0, 0, corrected);
    endfunction
  endclass

  class tb_slide;

    static task automatic load(input tb_sliding_code code);
      tb_lib::program_code(code);
      tb_lib::write_reg(REG_CFG_SLIDING, code.sliding_word());
      tb_lib::write_reg(REG_CFG_COMMIT_MASK, code.commit_mask);
    endtask

    static task automatic configure(input tb_sliding_code code);
      load(code);
      tb_lib::commit(1'b0);
      tb_lib::set_enable(1'b1);
    endtask

    static function tb_attempt new_attempt(input tb_sliding_code code, input int unsigned tag,
                                           input attempt_kind_e kind, input int unsigned middle_windows,
                                           input logic [15:0] outcome);
      tb_attempt attempt;
      attempt = new();
      attempt.build(code, tag, kind, middle_windows, outcome);
      return attempt;
    endfunction

    static function void expect_attempt(input tb_attempt attempt);
      tb_expect::expect_beat(attempt.expected, attempt.expected_mask);
    endfunction

    // queued without waiting; returns the id of the last beat
    static function int unsigned push(input tb_attempt attempt, input int unsigned first, input int unsigned count,
                                      input int unsigned gap);
      int unsigned id;
      id = 0;
      for (int k = first; k < first + count && k < attempt.beats; k++)
        id = tb_stream::push(attempt.data[k], attempt.user[k], attempt.last[k], gap);
      return id;
    endfunction

    static task automatic send(input tb_attempt attempt, input int unsigned first, input int unsigned count,
                               input int unsigned gap, output bit ok);
      ok = 1'b1;
      for (int k = first; k < first + count && k < attempt.beats && ok; k++)
        tb_stream::send(attempt.data[k], attempt.user[k], attempt.last[k], gap, ok);
    endtask

    // arrival rule: each window-ending beat accepted at least spacing cycles after the one before,
    // across attempts too
    static longint unsigned last_end = 0;

    static task automatic send_spaced(input tb_attempt attempt, input int unsigned first, input int unsigned count,
                                      input int unsigned spacing, output bit ok);
      ok = 1'b1;
      for (int k = first; k < first + count && k < attempt.beats && ok; k++) begin
        if (attempt.ends_window(k)) begin
          while (tb_clock::cycle + 1 < last_end + spacing) @(tb_clock::tick);
        end
        tb_stream::send(attempt.data[k], attempt.user[k], attempt.last[k], 0, ok);
        if (attempt.ends_window(k)) last_end = tb_clock::cycle;
      end
    endtask

    // snapshot, then the window and overrun counters
    static task automatic check_window_counters(input string label, input int unsigned windows,
                                                input int unsigned overruns);
      logic [31:0] value;
      tb_lib::write_reg(REG_CMD, 32'h4);
      tb_lib::read_reg(REG_STAT_WINDOWS, value);
      if (value !== windows) tb_error($sformatf("%s: STAT_WINDOWS %0d, expected %0d", label, value, windows));
      tb_lib::read_reg(REG_STAT_OVERRUNS, value);
      if (value !== overruns) tb_error($sformatf("%s: STAT_OVERRUNS %0d, expected %0d", label, value, overruns));
    endtask

    static task automatic check_counter(input string label, input int unsigned index, input int unsigned expected);
      logic [31:0] value;
      tb_lib::read_reg(APB_ADDR_W'(REG_STAT_BASE + 4 * index), value);
      if (value !== expected)
        tb_error($sformatf("%s: statistics counter %0d is %0d, expected %0d", label, index, value, expected));
    endtask
  endclass

endpackage
