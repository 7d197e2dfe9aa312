module tb_shifter;

  import imb_pkg::*;

  localparam int unsigned CONFIGS = 6;
  localparam int unsigned REPEATS = (Z_MAX > 8) ? 3 : 48;
  localparam int unsigned NET_REPEATS = (Z_MAX > 8) ? 1 : 24;
  localparam int unsigned DETAIL_LIMIT = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;

  typedef logic [7:0] lane_t;
  typedef lane_t [Z_MAX-1:0] word_t;

  // lane width and direction of each shifter under test
  localparam int unsigned CONFIG_BITS[CONFIGS] = '{POST_W, POST_W, DELTA_W, DELTA_W, 1, 1};
  localparam bit CONFIG_INVERSE[CONFIGS] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  int unsigned checks = 0;
  int unsigned mismatches = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $error("watchdog: still running after %0d cycles", cycle);
      $display("FAIL checks=%0d mismatches=%0d (watchdog)", checks, mismatches + 1);
      $fatal(1);
    end
  end

  // single shifters
  logic  [SHIFT_W-1:0]              shift;
  logic  [    Z_W-1:0]              z;
  word_t                            stimulus;
  word_t                            seen          [CONFIGS];

  logic  [  Z_MAX-1:0][ POST_W-1:0] in_post;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] in_delta;
  logic  [  Z_MAX-1:0]              in_bit;
  logic  [  Z_MAX-1:0][ POST_W-1:0] out_post_fwd;
  logic  [  Z_MAX-1:0][ POST_W-1:0] out_post_inv;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] out_delta_fwd;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] out_delta_inv;
  logic  [  Z_MAX-1:0]              out_bit_fwd;
  logic  [  Z_MAX-1:0]              out_bit_inv;

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_lane
    assign in_post[lane]  = stimulus[lane][POST_W-1:0];
    assign in_delta[lane] = stimulus[lane][DELTA_W-1:0];
    assign in_bit[lane]   = stimulus[lane][0];
    assign seen[0][lane]  = lane_t'(out_post_fwd[lane]);
    assign seen[1][lane]  = lane_t'(out_post_inv[lane]);
    assign seen[2][lane]  = lane_t'(out_delta_fwd[lane]);
    assign seen[3][lane]  = lane_t'(out_delta_inv[lane]);
    assign seen[4][lane]  = lane_t'(out_bit_fwd[lane]);
    assign seen[5][lane]  = lane_t'(out_bit_inv[lane]);
  end

  imb_shifter #(
      .LANE_BITS(POST_W),
      .INVERSE  (1'b0)
  ) u_post_fwd (
      .data_i (in_post),
      .shift_i(shift),
      .z_i    (z),
      .data_o (out_post_fwd)
  );

  imb_shifter #(
      .LANE_BITS(POST_W),
      .INVERSE  (1'b1)
  ) u_post_inv (
      .data_i (in_post),
      .shift_i(shift),
      .z_i    (z),
      .data_o (out_post_inv)
  );

  imb_shifter #(
      .LANE_BITS(DELTA_W),
      .INVERSE  (1'b0)
  ) u_delta_fwd (
      .data_i (in_delta),
      .shift_i(shift),
      .z_i    (z),
      .data_o (out_delta_fwd)
  );

  imb_shifter #(
      .LANE_BITS(DELTA_W),
      .INVERSE  (1'b1)
  ) u_delta_inv (
      .data_i (in_delta),
      .shift_i(shift),
      .z_i    (z),
      .data_o (out_delta_inv)
  );

  imb_shifter #(
      .LANE_BITS(1),
      .INVERSE  (1'b0)
  ) u_bit_fwd (
      .data_i (in_bit),
      .shift_i(shift),
      .z_i    (z),
      .data_o (out_bit_fwd)
  );

  imb_shifter #(
      .LANE_BITS(1),
      .INVERSE  (1'b1)
  ) u_bit_inv (
      .data_i (in_bit),
      .shift_i(shift),
      .z_i    (z),
      .data_o (out_bit_inv)
  );

  // shifter network
  logic        [  Z_W-1:0]              net_z;
  logic                                 net_fwd_valid;
  post_word_t  [SLOTS-1:0]              net_fwd_word;
  logic        [SLOTS-1:0][SHIFT_W-1:0] net_fwd_shift;
  post_word_t  [SLOTS-1:0]              net_fwd_word_s2;
  delta_word_t [SLOTS-1:0]              net_inv_delta;
  logic        [SLOTS-1:0][SHIFT_W-1:0] net_inv_shift;
  delta_word_t [SLOTS-1:0]              net_inv_delta_out;

  imb_shifter_net u_net (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .z_i           (net_z),
      .fwd_valid_s1_i(net_fwd_valid),
      .fwd_word_s1_i (net_fwd_word),
      .fwd_shift_s1_i(net_fwd_shift),
      .fwd_word_s2_o (net_fwd_word_s2),
      .inv_delta_s4_i(net_inv_delta),
      .inv_shift_s4_i(net_inv_shift),
      .inv_delta_s4_o(net_inv_delta_out)
  );

  bind imb_shifter_net imb_shifter_net_sva u_shifter_net_sva (.*);

  // check lane i reads column lane (i + s) mod z
  function automatic word_t rotate(word_t data, int unsigned bits, bit inverse, int unsigned size,
                                   int unsigned amount);
    word_t result = '0;
    lane_t mask = lane_t'((1 << bits) - 1);
    for (int unsigned lane = 0; lane < size; lane++) begin
      if (inverse) begin
        result[(lane+amount)%size] = data[lane] & mask;
      end else begin
        result[lane] = data[(lane+amount)%size] & mask;
      end
    end
    return result;
  endfunction

  function automatic word_t random_word(int unsigned pattern);
    word_t result;
    lane_t offset = lane_t'($urandom);
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      // distinct lane values make any misrouted lane visible
      result[lane] = (pattern == 0) ? lane_t'(lane) ^ offset : lane_t'($urandom);
    end
    return result;
  endfunction

  task automatic report(string what, string stimulus_text, word_t expected, word_t seen_word);
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) begin
      $display("%s mismatch", what);
      $display("  stimulus %s", stimulus_text);
      $display("  expected %h", expected);
      $display("  seen     %h", seen_word);
    end
    $error("%s mismatch", what);
  endtask

  function automatic string config_name(int unsigned index);
    return $sformatf("%s lanes of %0d bits", CONFIG_INVERSE[index] ? "inverse" : "forward",
                     CONFIG_BITS[index]);
  endfunction

  // every lifting size, every shift, both directions
  task automatic run_single();
    word_t expected;
    for (int unsigned size = 2; size <= Z_MAX; size++) begin
      for (int unsigned amount = 0; amount < size; amount++) begin
        for (int unsigned repeat_index = 0; repeat_index < REPEATS; repeat_index++) begin
          @(negedge clk);
          z = Z_W'(size);
          shift = SHIFT_W'(amount);
          stimulus = random_word(repeat_index);
          @(posedge clk);
          for (int unsigned index = 0; index < CONFIGS; index++) begin
            expected = rotate(stimulus, CONFIG_BITS[index], CONFIG_INVERSE[index], size, amount);
            checks++;
            if (seen[index] !== expected) begin
              string text = $sformatf("z=%0d shift=%0d data=%h", size, amount, stimulus);
              report($sformatf("shifter %s", config_name(index)), text, expected, seen[index]);
            end
          end
        end
      end
    end
  endtask

  task automatic drive_net(int unsigned size, int unsigned amount, int unsigned pattern);
    net_z = Z_W'(size);
    net_fwd_valid = ($urandom_range(3) != 0);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      word_t forward_data = random_word(pattern);
      word_t inverse_data = random_word(pattern);
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        net_fwd_word[slot][lane]  = post_t'(forward_data[lane]);
        net_inv_delta[slot][lane] = delta_t'(inverse_data[lane]);
      end
      net_fwd_shift[slot] = SHIFT_W'((amount + slot) % size);
      net_inv_shift[slot] = SHIFT_W'((amount + 5 * slot + 3) % size);
    end
  endtask

  // stage 2 register with its enable, inverse path in the same cycle
  task automatic run_net();
    word_t       forward_data;
    word_t       inverse_data;
    word_t       forward_expected;
    word_t       inverse_expected;
    word_t       forward_seen;
    word_t       inverse_seen;
    word_t       stage2_expected  [SLOTS];
    int unsigned stage2_size = 0;
    int unsigned stage2_shift     [SLOTS];
    word_t       stage2_input     [SLOTS];
    bit          loaded = 1'b0;

    @(negedge clk);
    for (int unsigned size = 2; size <= Z_MAX; size++) begin
      for (int unsigned amount = 0; amount < size; amount++) begin
        for (int unsigned repeat_index = 0; repeat_index < NET_REPEATS; repeat_index++) begin
          drive_net(size, amount, repeat_index);
          @(posedge clk);

          // inverse path
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
              inverse_data[lane] = lane_t'($unsigned(net_inv_delta[slot][lane]));
              inverse_seen[lane] = lane_t'($unsigned(net_inv_delta_out[slot][lane]));
            end
            inverse_expected = rotate(inverse_data, DELTA_W, 1'b1, size, int'(net_inv_shift[slot]));
            checks++;
            if (inverse_seen !== inverse_expected) begin
              string text = $sformatf(
                  "z=%0d shift=%0d delta=%h", size, net_inv_shift[slot], inverse_data
              );
              report($sformatf("network inverse slot %0d", slot), text, inverse_expected,
                     inverse_seen);
            end
          end

          // forward register loads on the enable only
          if (net_fwd_valid) begin
            loaded = 1'b1;
            stage2_size = size;
            for (int unsigned slot = 0; slot < SLOTS; slot++) begin
              for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
                forward_data[lane] = lane_t'($unsigned(net_fwd_word[slot][lane]));
              end
              stage2_input[slot] = forward_data;
              stage2_shift[slot] = int'(net_fwd_shift[slot]);
              stage2_expected[slot] = rotate(forward_data, POST_W, 1'b0, size, stage2_shift[slot]);
            end
          end

          @(negedge clk);
          if (loaded) begin
            for (int unsigned slot = 0; slot < SLOTS; slot++) begin
              for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
                forward_seen[lane] = lane_t'($unsigned(net_fwd_word_s2[slot][lane]));
              end
              forward_expected = stage2_expected[slot];
              checks++;
              if (forward_seen !== forward_expected) begin
                string text = $sformatf(
                    "z=%0d shift=%0d word=%h", stage2_size, stage2_shift[slot], stage2_input[slot]
                );
                report($sformatf("network forward slot %0d", slot), text, forward_expected,
                       forward_seen);
              end
            end
          end
        end
      end
    end
  endtask

  initial begin
    z = Z_W'(2);
    shift = '0;
    stimulus = '0;
    net_z = Z_W'(2);
    net_fwd_valid = 1'b0;
    net_fwd_word = '0;
    net_fwd_shift = '0;
    net_inv_delta = '0;
    net_inv_shift = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_single();
    run_net();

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
