module tb_benes;

  import imb_pkg::*;

  localparam int unsigned LANE_BITS = 8;
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned LANE_WORDS = (Z_MAX * LANE_BITS + WORD_BITS - 1) / WORD_BITS;
  localparam int unsigned MASK_WORDS = (Z_MAX + WORD_BITS - 1) / WORD_BITS;
  localparam int unsigned CASE_WORDS = PERM_SETTING_WORDS + 4 * LANE_WORDS + MASK_WORDS;
  localparam int unsigned CASES_MAX = 512;
  localparam int unsigned FILE_WORDS = 1 + CASES_MAX * CASE_WORDS;
  localparam int unsigned WIDTHS = 3;
  localparam int unsigned DETAIL_LIMIT = 5;

  // lane widths of the networks under test
  localparam int unsigned WIDTH_BITS[WIDTHS] = '{POST_W, DELTA_W, 1};

  typedef logic [LANE_BITS-1:0] lane_t;
  typedef lane_t [Z_MAX-1:0] word_t;
  typedef logic [PERM_SETTING_W-1:0] setting_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  int unsigned checks = 0;
  int unsigned mismatches = 0;

  logic [WORD_BITS-1:0] case_words[FILE_WORDS];

  always #5 clk = ~clk;

  // networks of every width in both directions
  setting_t setting;
  word_t    stimulus;
  word_t    fwd_seen [WIDTHS];
  word_t    inv_seen [WIDTHS];

  for (genvar index = 0; index < WIDTHS; index++) begin : g_width
    localparam int unsigned WIDTH = WIDTH_BITS[index];

    logic [Z_MAX-1:0][WIDTH-1:0] data;
    logic [Z_MAX-1:0][WIDTH-1:0] fwd_data;
    logic [Z_MAX-1:0][WIDTH-1:0] inv_data;

    for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
      assign data[lane] = stimulus[lane][WIDTH-1:0];
      assign fwd_seen[index][lane] = lane_t'(fwd_data[lane]);
      assign inv_seen[index][lane] = lane_t'(inv_data[lane]);
    end

    imb_benes #(
        .INVERSE(1'b0),
        .WIDTH  (WIDTH)
    ) u_fwd (
        .setting_i(setting),
        .data_i   (data),
        .data_o   (fwd_data)
    );

    imb_benes #(
        .INVERSE(1'b1),
        .WIDTH  (WIDTH)
    ) u_inv (
        .setting_i(setting),
        .data_i   (data),
        .data_o   (inv_data)
    );
  end

  // shifter network with its permutation positions, circulant positions unshifted
  logic                                             net_fwd_valid;
  post_word_t  [     SLOTS-1:0]                     net_fwd_word;
  post_word_t  [     SLOTS-1:0]                     net_fwd_word_s2;
  delta_word_t [     SLOTS-1:0]                     net_inv_delta;
  delta_word_t [     SLOTS-1:0]                     net_inv_delta_out;
  logic        [PERM_SLOTS-1:0]                     net_fwd_perm;
  logic        [PERM_SLOTS-1:0]                     net_inv_perm;
  logic        [PERM_SLOTS-1:0][PERM_SETTING_W-1:0] net_setting;
  lane_mask_t  [PERM_SLOTS-1:0]                     net_active;

  imb_shifter_net u_net (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .z_i             (Z_W'(Z_MAX)),
      .fwd_valid_s1_i  (net_fwd_valid),
      .fwd_word_s1_i   (net_fwd_word),
      .fwd_shift_s1_i  ('0),
      .fwd_word_s2_o   (net_fwd_word_s2),
      .inv_delta_s4_i  (net_inv_delta),
      .inv_shift_s4_i  ('0),
      .inv_wrap_s4_i   ('0),
      .inv_lane_valid_i('0),
      .inv_delta_s4_o  (net_inv_delta_out),
      .fwd_perm_s1_i   (net_fwd_perm),
      .fwd_setting_s1_i(net_setting),
      .inv_perm_s4_i   (net_inv_perm),
      .inv_setting_s4_i(net_setting),
      .inv_active_s4_i (net_active)
  );

  bind imb_shifter_net imb_shifter_net_sva u_shifter_net_sva (.*);

  function automatic word_t lanes_of(int unsigned first);
    word_t result;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      result[lane] = case_words[first+lane/4][8*(lane%4)+:8];
    end
    return result;
  endfunction

  function automatic word_t low_bits(word_t data, int unsigned bits);
    word_t result;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      result[lane] = data[lane] & lane_t'((1 << bits) - 1);
    end
    return result;
  endfunction

  function automatic word_t post_lanes(post_word_t data);
    word_t result;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      result[lane] = lane_t'(data[lane]);
    end
    return result;
  endfunction

  function automatic word_t delta_lanes(delta_word_t data);
    word_t result;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      result[lane] = lane_t'(data[lane]) & lane_t'((1 << DELTA_W) - 1);
    end
    return result;
  endfunction

  task automatic compare(string what, int unsigned number, word_t seen, word_t expected);
    checks++;
    if (seen !== expected) begin
      mismatches++;
      if (mismatches <= DETAIL_LIMIT) begin
        $display("ERROR: case %0d %s: got %h, expected %h", number, what, seen, expected);
      end
    end
  endtask

  task automatic run_case(int unsigned number);
    int unsigned first;
    word_t       data;
    word_t       forward;
    word_t       inverse;
    word_t       masked;
    lane_mask_t  mask;
    bit          second_perm;

    first = 1 + number * CASE_WORDS;
    for (int unsigned bit_index = 0; bit_index < PERM_SETTING_W; bit_index++) begin
      setting[bit_index] = case_words[first+bit_index/WORD_BITS][bit_index%WORD_BITS];
    end
    first += PERM_SETTING_WORDS;
    data = lanes_of(first);
    forward = lanes_of(first + LANE_WORDS);
    inverse = lanes_of(first + 2 * LANE_WORDS);
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      mask[lane] = case_words[first+3*LANE_WORDS+lane/WORD_BITS][lane%WORD_BITS];
    end
    masked = lanes_of(first + 3 * LANE_WORDS + MASK_WORDS);

    // single networks
    stimulus = data;
    #1;
    for (int unsigned index = 0; index < WIDTHS; index++) begin
      compare($sformatf("forward width %0d", WIDTH_BITS[index]), number, fwd_seen[index],
              low_bits(forward, WIDTH_BITS[index]));
      compare($sformatf("inverse width %0d", WIDTH_BITS[index]), number, inv_seen[index],
              low_bits(inverse, WIDTH_BITS[index]));
    end

    // the second permutation position takes the shifter path on odd cases
    second_perm = number[0] == 1'b0;
    @(negedge clk);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        net_fwd_word[slot][lane] = post_t'(data[lane] + lane_t'(slot));
        net_inv_delta[slot][lane] = delta_t'(data[lane] + lane_t'(slot));
      end
    end
    net_fwd_valid = 1'b1;
    net_fwd_perm = {second_perm, 1'b1};
    net_inv_perm = {second_perm, 1'b1};
    net_setting = {PERM_SLOTS{setting}};
    net_active = {PERM_SLOTS{mask}};
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      net_fwd_word[PERM_FIRST_SLOT][lane] = post_t'(data[lane]);
      net_inv_delta[PERM_FIRST_SLOT][lane] = delta_t'(data[lane]);
    end
    #1;
    compare("network inverse", number, delta_lanes(net_inv_delta_out[PERM_FIRST_SLOT]),
            low_bits(masked, DELTA_W));
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot != PERM_FIRST_SLOT && !(slot == PERM_FIRST_SLOT + 1 && second_perm)) begin
        compare($sformatf("network inverse slot %0d", slot), number, delta_lanes(net_inv_delta_out[slot]),
                delta_lanes(net_inv_delta[slot]));
      end
    end

    @(posedge clk);
    #1;
    net_fwd_valid = 1'b0;
    compare("network forward", number, post_lanes(net_fwd_word_s2[PERM_FIRST_SLOT]), forward);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot != PERM_FIRST_SLOT && !(slot == PERM_FIRST_SLOT + 1 && second_perm)) begin
        compare($sformatf("network forward slot %0d", slot), number, post_lanes(net_fwd_word_s2[slot]),
                post_lanes(net_fwd_word[slot]));
      end
    end

    // stage 2 holds without a valid
    net_fwd_word = ~net_fwd_word;
    @(posedge clk);
    #1;
    compare("network forward hold", number, post_lanes(net_fwd_word_s2[PERM_FIRST_SLOT]), forward);
  endtask

  initial begin
    string       path;
    int unsigned count;
    int unsigned seed;

    // the cases are fixed, the seed is only reported
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("CASES=%s", path)) begin
      path = $sformatf("dv/tests/cases/benes_z%0d.hex", Z_MAX);
    end
    $display("INFO: %0t: test unit_benes, seed %0d", $time, seed);
    $display("INFO: %0t: cases from %s", $time, path);

    setting = '0;
    stimulus = '0;
    net_fwd_valid = 1'b0;
    net_fwd_word = '0;
    net_inv_delta = '0;
    net_fwd_perm = '0;
    net_inv_perm = '0;
    net_setting = '0;
    net_active = '0;
    for (int unsigned index = 0; index < FILE_WORDS; index++) begin
      case_words[index] = 'x;
    end
    $readmemh(path, case_words);

    // a missing or empty case file is a failure
    count = 0;
    if ($isunknown(case_words[0]) || case_words[0] == '0 || case_words[0] > CASES_MAX) begin
      $display("ERROR: no cases read from %s", path);
      mismatches++;
    end else if ($isunknown(case_words[case_words[0]*CASE_WORDS])) begin
      $display("ERROR: %s ends before its last case", path);
      mismatches++;
    end else begin
      count = case_words[0];
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned number = 0; number < count; number++) begin
      run_case(number);
    end

    repeat (2) @(negedge clk);
    if (mismatches == 0) begin
      $display("PASS checks=%0d mismatches=0", checks);
    end else begin
      $display("FAIL checks=%0d mismatches=%0d", checks, mismatches);
      // a raised error limit leaves the exit status at 0 after $finish
      $fatal(1);
    end
    $finish;
  end

endmodule
