package tb_pkg;

  import imb_pkg::*;

  // error accounting
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  function automatic void tb_error(input string message);
    error_count++;
    $display("ERROR: %0t: %s", $time, message);
  endfunction

  function automatic void tb_info(input string message);
    $display("INFO: %0t: %s", $time, message);
  endfunction

  // xorshift generator, so that every simulator draws the same stimulus for a seed
  int unsigned rng_state = 32'h2545_F491;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = seed ^ 32'h9E37_79B9;
    if (rng_state == 0) rng_state = 32'h1;
  endfunction

  function automatic int unsigned rand32();
    int unsigned x;
    x = rng_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    rng_state = x;
    return x;
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic logic [63:0] rand64();
    return {rand32(), rand32()};
  endfunction

  function automatic logic [63:0] lane_mask(input int unsigned z);
    return (z >= 64) ? '1 : ((64'd1 << z) - 64'd1);
  endfunction

  function automatic int unsigned max2(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // decision beat fields
  localparam logic [63:0] BEAT_ALL = '1;

  function automatic logic [63:0] make_beat(input int unsigned tag, input bit accept, input bit converged,
                                            input int unsigned status, input int unsigned iterations,
                                            input int unsigned confidence, input int unsigned correction,
                                            input int unsigned corrected);
    decision_beat_t beat;
    beat = '0;
    beat.tag = TAG_W'(tag);
    beat.accept = accept;
    beat.converged = converged;
    beat.status = 2'(status);
    beat.iterations = 6'(iterations);
    beat.confidence = CONF_W'(confidence);
    beat.correction = CORRECTION_W'(correction);
    beat.corrected = OUTCOME_W'(corrected);
    return beat;
  endfunction

  function automatic string beat_text(input logic [63:0] data);
    decision_beat_t beat;
    beat = data;
    return $sformatf("tag %0d acc %0d conv %0d st %0d it %0d conf %0d corr %h out %h osd %0d erased %0d",
                     beat.tag, beat.accept, beat.converged, beat.status, beat.iterations,
                     beat.confidence, beat.correction, beat.corrected, beat.osd, beat.erased);
  endfunction

  function automatic logic [63:0] with_osd(input logic [63:0] data, input bit osd);
    decision_beat_t beat;
    beat = data;
    beat.osd = osd;
    return beat;
  endfunction

  function automatic logic [63:0] with_erased(input logic [63:0] data, input bit erased);
    decision_beat_t beat;
    beat = data;
    beat.erased = erased;
    return beat;
  endfunction

  // longest job on the stream: eight rounds of one detector beat and three flag beats
  localparam int unsigned JOB_BEATS_MAX = 32;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLED
  } ready_mode_e;

  // job kinds the testbench predicts without a model
  typedef enum int {
    JOB_ZERO,
    JOB_STUCK
  } job_kind_e;

  // code whose block-rows 0 and 1 are equal, so detector rows that differ there can never be met
  class tb_code;
    int unsigned mb;
    int unsigned nb;
    int unsigned z;
    int unsigned rounds;
    int unsigned beats_per_round;
    int unsigned norm = 12;
    int unsigned iter_cap = 32;
    int unsigned logicals = 0;
    int unsigned threshold = 0;
    int unsigned check_mask = 0;
    int unsigned deadline = 432;
    int unsigned prior = 10;
    bit osd_enable = 1'b0;
    bit osd_accept = 1'b0;
    int unsigned osd_k = 32;
    int unsigned osd_order = 4;
    int unsigned osd_threshold = 0;
    int unsigned osd_cost_limit = OSD_COST_MAX;
    int unsigned flag_beats = 0;
    int unsigned erasure_prior = 0;
    int unsigned erasure_limit = ERASED_MAX;
    bit source_enable[NB_MAX];
    int unsigned source_word[NB_MAX];
    bit slot_valid[MB_MAX][SLOTS];
    int unsigned slot_col[MB_MAX][SLOTS];
    int unsigned slot_shift[MB_MAX][SLOTS];

    function void clear_slots();
      for (int row = 0; row < MB_MAX; row++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_valid[row][slot] = 1'b0;
          slot_col[row][slot] = 0;
          slot_shift[row][slot] = 0;
        end
      end
    endfunction

    function int unsigned job_cycles();
      return JOB_FIXED_CYCLES + 2 * nb + (iter_cap + 1) * max2(mb, PIPE_DEPTH) + 3 * PIPE_DEPTH;
    endfunction

    function int unsigned round_beats();
      return beats_per_round + flag_beats;
    endfunction

    function int unsigned beats();
      return rounds * round_beats();
    endfunction

    // O(b), charged on top of J(b) when OSD is enabled
    function int unsigned osd_cycles();
      return OSD_FIXED_CYCLES + nb + osd_k + 2 * ((osd_k + OSD_GROUP - 1) / OSD_GROUP);
    endfunction

    function int unsigned osd_job_cycles();
      return job_cycles() + (osd_enable ? osd_cycles() : 0);
    endfunction

    function logic [31:0] osd_word();
      return 32'(osd_enable) | (32'(osd_accept) << 1) | (32'(osd_k) << 8) | (32'(osd_order) << 16);
    endfunction

    function logic [31:0] osd_limits_word();
      return 32'(osd_threshold) | (32'(osd_cost_limit) << 16);
    endfunction

    function logic [31:0] erasure_word();
      return 32'(flag_beats) | (32'(erasure_prior) << 8) | (32'(erasure_limit) << 16);
    endfunction

    function logic [31:0] source_value(input int unsigned column);
      return 32'(source_enable[column]) | (32'(source_word[column]) << 8);
    endfunction

    function void clear_sources();
      for (int column = 0; column < NB_MAX; column++) begin
        source_enable[column] = 1'b0;
        source_word[column] = 0;
      end
    endfunction

    function logic [31:0] geometry_word();
      return 32'(mb) | (32'(nb) << 4) | (32'(z) << 9) | (32'(rounds) << 16) | (32'(beats_per_round) << 20);
    endfunction

    function logic [31:0] decode_word();
      return 32'(norm) | (32'(iter_cap) << 8) | (32'(logicals) << 16);
    endfunction

    function logic [31:0] threshold_word();
      return 32'(threshold) | (32'(check_mask) << 16);
    endfunction

    function logic [31:0] slot_word(input int unsigned row, input int unsigned slot);
      return 32'(slot_shift[row][slot]) | (32'(slot_col[row][slot]) << 8) | (32'(slot_valid[row][slot]) << 16);
    endfunction
  endclass

  function automatic tb_code small_code(input int unsigned rounds);
    tb_code code;
    code = new();
    code.mb = 2;
    code.nb = 4;
    code.z = 4;
    code.rounds = rounds;
    code.beats_per_round = 2 / rounds;
    code.clear_slots();
    for (int row = 0; row < 2; row++) begin
      for (int slot = 0; slot < 4; slot++) begin
        code.slot_valid[row][slot] = 1'b1;
        code.slot_col[row][slot] = slot;
        code.slot_shift[row][slot] = (slot * 3 + 1) % 4;
      end
    end
    return code;
  endfunction

  function automatic tb_code full_code(input int unsigned rounds);
    tb_code code;
    int unsigned source;
    code = new();
    code.mb = 8;
    code.nb = 24;
    code.z = 64;
    code.rounds = rounds;
    code.beats_per_round = 8 / rounds;
    code.clear_slots();
    for (int row = 0; row < 8; row++) begin
      source = (row == 1) ? 0 : row;
      for (int slot = 0; slot < 12; slot++) begin
        code.slot_valid[row][slot] = 1'b1;
        code.slot_col[row][slot] = (3 * source + slot) % 24;
        code.slot_shift[row][slot] = (7 * source + 13 * slot + 5) % 64;
      end
    end
    return code;
  endfunction

  // one job as the aggregator sends it, with the decision the specification predicts
  class tb_job;
    int unsigned tag;
    job_kind_e kind;
    logic [15:0] outcome;
    int unsigned beats;
    logic [63:0] data[JOB_BEATS_MAX];
    logic [TUSER_W-1:0] user[JOB_BEATS_MAX];
    bit last[JOB_BEATS_MAX];
    logic [63:0] expected;
    logic [63:0] expected_mask;

    function void build(input tb_code code, input int unsigned job_tag, input job_kind_e job_kind,
                        input logic [15:0] job_outcome);
      logic [63:0] detector[8];
      logic [63:0] raw[8];
      logic [63:0] active;
      int unsigned round;
      bit accept;
      tag = job_tag & 8'hFF;
      kind = job_kind;
      outcome = job_outcome;
      beats = code.beats();
      active = lane_mask(code.z);
      for (int k = 0; k < 8; k++) begin
        detector[k] = '0;
        raw[k] = '0;
      end
      if (kind == JOB_STUCK) begin
        detector[0] = (rand64() & active) | 64'd1;
        detector[1] = detector[0] ^ (64'd1 << rand_range(0, code.z - 1));
        for (int k = 2; k < beats; k++) detector[k] = rand64() & active;
      end
      for (int k = 0; k < beats; k++) begin
        raw[k] = detector[k];
        if (k >= code.beats_per_round) raw[k] ^= raw[k-code.beats_per_round];
        data[k] = (raw[k] & active) | (rand64() & ~active);
        round = (k / code.beats_per_round) % 8;
        user[k] = {16'(rand32()), 3'(round), 8'(tag)};
        last[k] = (k == beats - 1);
      end
      user[beats-1][TUSER_W-1:TAG_W+ROUND_W] = outcome;
      expected_mask = BEAT_ALL;
      if (kind == JOB_ZERO) begin
        accept = ((outcome & code.check_mask[15:0]) == 0) && (CONF_FULL >= code.threshold);
        expected = make_beat(tag, accept, 1'b1, STATUS_DECODED, 0, CONF_FULL, 0, outcome);
      end else begin
        expected = make_beat(tag, 1'b0, 1'b0, STATUS_DECODED, code.iter_cap, CONF_FULL, 0, outcome);
      end
    endfunction

    // a job cut short by a flush or by a new round-0 tag closes without its outcome
    function logic [63:0] frame_error_beat(input logic [15:0] corrected);
      return make_beat(tag, 1'b0, 1'b0, STATUS_FRAME_ERROR, 0, 0, 0, corrected);
    endfunction

    function logic [63:0] timeout_beat();
      return make_beat(tag, 1'b0, 1'b0, STATUS_TIMEOUT, 0, 0, 0, outcome);
    endfunction
  endclass

endpackage
