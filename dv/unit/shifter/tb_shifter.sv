module tb_shifter;

  import imb_pkg::*;

  localparam int unsigned CONFIGS = 9;
  localparam int unsigned REPEATS = (Z_MAX > 8) ? 3 : 48;
  localparam int unsigned NET_REPEATS = (Z_MAX > 8) ? 1 : 24;
  localparam int unsigned RANDOM_JOBS = (Z_MAX > 8) ? 300 : 400;
  localparam int unsigned EMPTY_CYCLES = 8;
  localparam int unsigned DETAIL_LIMIT = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;

  typedef logic [7:0] lane_t;
  typedef lane_t [Z_MAX-1:0] word_t;

  // lane width, direction and control source of each shifter under test
  localparam int unsigned CONFIG_BITS[CONFIGS] = '{
      POST_W, POST_W, DELTA_W, DELTA_W, 1, 1, POST_W, DELTA_W, 1
  };
  localparam bit CONFIG_INVERSE[CONFIGS] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};
  localparam bit CONFIG_GIVEN[CONFIGS] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  int unsigned checks = 0;
  int unsigned mismatches = 0;
  int unsigned seed = 1;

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

  // controls as the core registers them for the inverse shifters. z_i is not read under given controls, so it is
  // driven with a random value.
  logic  [    Z_W-1:0]              given_wrap;
  lane_mask_t                       given_lanes;
  logic  [    Z_W-1:0]              given_z;

  logic  [  Z_MAX-1:0][ POST_W-1:0] in_post;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] in_delta;
  logic  [  Z_MAX-1:0]              in_bit;
  logic  [  Z_MAX-1:0][ POST_W-1:0] out_post_fwd;
  logic  [  Z_MAX-1:0][ POST_W-1:0] out_post_inv;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] out_delta_fwd;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] out_delta_inv;
  logic  [  Z_MAX-1:0]              out_bit_fwd;
  logic  [  Z_MAX-1:0]              out_bit_inv;
  logic  [  Z_MAX-1:0][ POST_W-1:0] out_post_given;
  logic  [  Z_MAX-1:0][DELTA_W-1:0] out_delta_given;
  logic  [  Z_MAX-1:0]              out_bit_given;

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
    assign seen[6][lane]  = lane_t'(out_post_given[lane]);
    assign seen[7][lane]  = lane_t'(out_delta_given[lane]);
    assign seen[8][lane]  = lane_t'(out_bit_given[lane]);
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

  imb_shifter #(
      .LANE_BITS     (POST_W),
      .INVERSE       (1'b1),
      .CONTROLS_GIVEN(1'b1)
  ) u_post_given (
      .data_i      (in_post),
      .shift_i     (shift),
      .z_i         (given_z),
      .wrap_i      (given_wrap),
      .lane_valid_i(given_lanes),
      .data_o      (out_post_given)
  );

  imb_shifter #(
      .LANE_BITS     (DELTA_W),
      .INVERSE       (1'b1),
      .CONTROLS_GIVEN(1'b1)
  ) u_delta_given (
      .data_i      (in_delta),
      .shift_i     (shift),
      .z_i         (given_z),
      .wrap_i      (given_wrap),
      .lane_valid_i(given_lanes),
      .data_o      (out_delta_given)
  );

  imb_shifter #(
      .LANE_BITS     (1),
      .INVERSE       (1'b1),
      .CONTROLS_GIVEN(1'b1)
  ) u_bit_given (
      .data_i      (in_bit),
      .shift_i     (shift),
      .z_i         (given_z),
      .wrap_i      (given_wrap),
      .lane_valid_i(given_lanes),
      .data_o      (out_bit_given)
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
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .z_i             (net_z),
      .fwd_valid_s1_i  (net_fwd_valid),
      .fwd_word_s1_i   (net_fwd_word),
      .fwd_shift_s1_i  (net_fwd_shift),
      .fwd_word_s2_o   (net_fwd_word_s2),
      .inv_delta_s4_i  (net_inv_delta),
      .inv_shift_s4_i  (net_inv_shift),
      .inv_delta_s4_o  (net_inv_delta_out),
      .fwd_perm_s1_i   ('0),
      .fwd_setting_s1_i('0),
      .inv_perm_s4_i   ('0),
      .inv_setting_s4_i('0),
      .inv_active_s4_i ('0)
  );

  // network with the controls of the core
  logic                                 job_accept;
  logic        [  Z_W-1:0]              job_next_z;
  logic        [  Z_W-1:0]              job_z_q;
  lane_mask_t                           job_lanes_q;
  logic                                 row_next_valid;
  logic        [SLOTS-1:0][SHIFT_W-1:0] row_next_shift;
  logic        [SLOTS-1:0][SHIFT_W-1:0] row_shift_s4_q;
  logic        [SLOTS-1:0][  Z_W-1:0]   row_wrap_s4_q;
  logic        [  Z_W-1:0]              wrap_z_next;
  post_word_t  [SLOTS-1:0]              given_fwd_word_s2;
  delta_word_t [SLOTS-1:0]              given_delta;
  delta_word_t [SLOTS-1:0]              given_delta_out;
  logic                                 given_fwd_valid;
  bit                                   given_forward_loaded = 1'b0;
  word_t                                given_forward_expected[SLOTS];
  string                                given_forward_text[SLOTS];

  assign wrap_z_next = job_accept ? job_next_z : job_z_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_z_q <= '0;
      job_lanes_q <= '0;
    end else if (job_accept) begin
      job_z_q <= job_next_z;
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        job_lanes_q[lane] <= (Z_W'(lane) < job_next_z);
      end
    end
  end

  // a bubble keeps the stage 4 row, and its wrap is formed again from the kept shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_shift_s4_q <= '0;
      row_wrap_s4_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (row_next_valid) begin
          row_shift_s4_q[slot] <= row_next_shift[slot];
        end
        row_wrap_s4_q[slot] <= wrap_z_next
            - Z_W'(row_next_valid ? row_next_shift[slot] : row_shift_s4_q[slot]);
      end
    end
  end

  imb_shifter_net #(
      .CONTROLS_GIVEN(1'b1)
  ) u_net_given (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .z_i             (job_z_q),
      .fwd_valid_s1_i  (given_fwd_valid),
      .fwd_word_s1_i   (net_fwd_word),
      .fwd_shift_s1_i  (net_fwd_shift),
      .fwd_word_s2_o   (given_fwd_word_s2),
      .inv_delta_s4_i  (given_delta),
      .inv_shift_s4_i  (row_shift_s4_q),
      .inv_wrap_s4_i   (row_wrap_s4_q),
      .inv_lane_valid_i(job_lanes_q),
      .inv_delta_s4_o  (given_delta_out),
      .fwd_perm_s1_i   ('0),
      .fwd_setting_s1_i('0),
      .inv_perm_s4_i   ('0),
      .inv_setting_s4_i('0),
      .inv_active_s4_i ('0)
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

  // lanes outside the mask take no part
  function automatic word_t mask_lanes(word_t data, lane_mask_t lanes);
    word_t result = '0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      if (lanes[lane]) begin
        result[lane] = data[lane];
      end
    end
    return result;
  endfunction

  function automatic lane_mask_t lanes_below(int unsigned size);
    lane_mask_t result = '0;
    for (int unsigned lane = 0; lane < size; lane++) begin
      result[lane] = 1'b1;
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
    return $sformatf("%s lanes of %0d bits%s", CONFIG_INVERSE[index] ? "inverse" : "forward",
                     CONFIG_BITS[index], CONFIG_GIVEN[index] ? " with given controls" : "");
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
          given_wrap = Z_W'(size - amount);
          given_lanes = lanes_below(size);
          given_z = Z_W'($urandom);
          @(posedge clk);
          for (int unsigned index = 0; index < CONFIGS; index++) begin
            expected = rotate(stimulus, CONFIG_BITS[index], CONFIG_INVERSE[index], size, amount);
            checks++;
            if (seen[index] !== expected) begin
              string text = $sformatf(
                  "z=%0d shift=%0d wrap=%0d lanes=%h z_i=%0d data=%h", size, amount, given_wrap,
                  given_lanes, given_z, stimulus
              );
              report($sformatf("shifter %s", config_name(index)), text, expected, seen[index]);
            end
          end
        end
      end
    end
  endtask

  // reset values of the core's registers (wrap 0, empty mask)
  task automatic run_single_empty();
    for (int unsigned repeat_index = 0; repeat_index < REPEATS; repeat_index++) begin
      @(negedge clk);
      shift = '0;
      stimulus = random_word(repeat_index);
      given_wrap = '0;
      given_lanes = '0;
      given_z = Z_W'($urandom);
      @(posedge clk);
      for (int unsigned index = 0; index < CONFIGS; index++) begin
        if (CONFIG_GIVEN[index]) begin
          checks++;
          if (seen[index] !== '0) begin
            string text = $sformatf("wrap=0 lanes=0 z_i=%0d data=%h", given_z, stimulus);
            report($sformatf("shifter %s", config_name(index)), text, '0, seen[index]);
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

  function automatic int unsigned random_size();
    case ($urandom_range(3))
      0: return 2;
      1: return Z_MAX;
      default: return $urandom_range(Z_MAX, 2);
    endcase
  endfunction

  function automatic int unsigned random_shift(int unsigned size);
    case ($urandom_range(3))
      0: return 0;
      1: return size - 1;
      default: return $urandom_range(size - 1, 0);
    endcase
  endfunction

  // drives the next stage 4 row, the deltas of the current one and a forward word, then checks
  task automatic given_cycle(bit accept, int unsigned next_size, bit next_valid,
                             int unsigned next_amount, bit random_shifts, int unsigned pattern);
    int unsigned size;
    word_t       delta_data;
    word_t       delta_seen;
    word_t       expected;
    word_t       forward_data;
    word_t       forward_seen;

    @(negedge clk);

    // forward word loaded by the previous cycle
    if (given_forward_loaded) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
          forward_seen[lane] = lane_t'($unsigned(given_fwd_word_s2[slot][lane]));
        end
        checks++;
        if (forward_seen !== given_forward_expected[slot]) begin
          report($sformatf("network with given controls, forward slot %0d", slot),
                 given_forward_text[slot], given_forward_expected[slot], forward_seen);
        end
      end
    end

    size = int'(job_z_q);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      delta_data = random_word(pattern);
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        given_delta[slot][lane] = delta_t'(delta_data[lane]);
      end
    end

    job_accept = accept;
    job_next_z = Z_W'(next_size);
    row_next_valid = next_valid;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      row_next_shift[slot] = SHIFT_W'(random_shifts ? random_shift(next_size)
                                                    : (next_amount + 5 * slot + 3) % next_size);
    end

    // forward path at the z of the current job
    given_fwd_valid = (size >= 2) && ($urandom_range(3) != 0);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      forward_data = random_word(pattern);
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        net_fwd_word[slot][lane] = post_t'(forward_data[lane]);
      end
      net_fwd_shift[slot] = (size >= 2) ? SHIFT_W'(random_shift(size)) : '0;
    end
    #1;

    // a row kept from a job with a larger z can hold a shift at or above the new z, and its wrap then wraps
    // around. the core writes nothing back from such a row, so that slot is not checked.
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (size != 0 && int'(row_shift_s4_q[slot]) >= size) begin
        continue;
      end
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        delta_data[lane] = lane_t'($unsigned(given_delta[slot][lane]));
        delta_seen[lane] = lane_t'($unsigned(given_delta_out[slot][lane]));
      end
      expected = mask_lanes(rotate(delta_data, DELTA_W, 1'b1, size, int'(row_shift_s4_q[slot])),
                            lanes_below(size));
      checks++;
      if (delta_seen !== expected) begin
        string text = $sformatf(
            "z=%0d shift=%0d wrap=%0d lanes=%h delta=%h", size, row_shift_s4_q[slot],
            row_wrap_s4_q[slot], job_lanes_q, delta_data
        );
        report($sformatf("network with given controls, inverse slot %0d", slot), text, expected,
               delta_seen);
      end
    end

    if (given_fwd_valid) begin
      given_forward_loaded = 1'b1;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
          forward_data[lane] = lane_t'($unsigned(net_fwd_word[slot][lane]));
        end
        given_forward_expected[slot] = rotate(forward_data, POST_W, 1'b0, size,
                                              int'(net_fwd_shift[slot]));
        given_forward_text[slot] = $sformatf(
            "z=%0d shift=%0d word=%h", size, net_fwd_shift[slot], forward_data
        );
      end
    end
  endtask

  // the core takes a job only while idle, so z and the mask change while the last row of the previous job is kept,
  // and the first row of the new job follows some cycles later
  task automatic start_job(int unsigned size, int unsigned pattern);
    given_cycle(1'b1, size, 1'b0, 0, 1'b1, pattern);
    repeat ($urandom_range(2)) begin
      given_cycle(1'b0, size, 1'b0, 0, 1'b1, pattern);
    end
  endtask

  // registers load at the edge that brings a row into stage 4, deltas follow at the falling edge
  task automatic run_given();
    net_fwd_valid = 1'b0;
    job_accept = 1'b0;
    job_next_z = '0;
    row_next_valid = 1'b0;
    row_next_shift = '0;

    // registers as reset: wrap 0 and the empty mask
    for (int unsigned cycle_index = 0; cycle_index < EMPTY_CYCLES; cycle_index++) begin
      given_cycle(1'b0, 2, 1'b0, 0, 1'b1, cycle_index);
    end

    // every lifting size and every shift
    for (int unsigned size = 2; size <= Z_MAX; size++) begin
      for (int unsigned amount = 0; amount < size; amount++) begin
        for (int unsigned repeat_index = 0; repeat_index < NET_REPEATS; repeat_index++) begin
          if (amount == 0 && repeat_index == 0) begin
            start_job(size, repeat_index);
          end else if ($urandom_range(3) == 0) begin
            given_cycle(1'b0, size, 1'b0, amount, 1'b0, repeat_index);
          end
          given_cycle(1'b0, size, 1'b1, amount, 1'b0, repeat_index);
        end
      end
    end

    // random jobs, biased to the edge sizes and shifts
    for (int unsigned job = 0; job < RANDOM_JOBS; job++) begin
      int unsigned size = random_size();
      int unsigned rows = $urandom_range(6, 1);
      start_job(size, job);
      given_cycle(1'b0, size, 1'b1, 0, 1'b1, job);
      for (int unsigned row = 1; row < rows; row++) begin
        given_cycle(1'b0, size, ($urandom_range(3) != 0), 0, 1'b1, row);
      end
    end
    given_cycle(1'b0, int'(job_z_q), 1'b0, 0, 1'b1, 0);

    // reset in mid-run brings back wrap 0 and the empty mask
    @(negedge clk);
    rst_n = 1'b0;
    given_forward_loaded = 1'b0;
    given_fwd_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle_index = 0; cycle_index < EMPTY_CYCLES; cycle_index++) begin
      given_cycle(1'b0, 2, 1'b0, 0, 1'b1, cycle_index);
    end
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    $display("INFO: %0t: test unit_shifter, seed %0d", $time, seed);

    z = Z_W'(2);
    shift = '0;
    stimulus = '0;
    net_z = Z_W'(2);
    net_fwd_valid = 1'b0;
    net_fwd_word = '0;
    net_fwd_shift = '0;
    net_inv_delta = '0;
    net_inv_shift = '0;
    given_wrap = '0;
    given_lanes = '0;
    given_z = '0;
    job_accept = 1'b0;
    job_next_z = '0;
    row_next_valid = 1'b0;
    row_next_shift = '0;
    given_delta = '0;
    given_fwd_valid = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_single();
    run_single_empty();
    run_net();
    run_given();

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
