module imb_cnp
  import imb_pkg::*;
(
    input logic clk_i,

    // stage 2
    input logic                     array_cnp_load_s2_i,
    input post_t        [SLOTS-1:0] array_cnp_post_s2_i,
    input logic         [SLOTS-1:0] array_cnp_active_s2_i,
    input logic                     array_cnp_syndrome_s2_i,
    input check_state_t             array_cnp_state_s2_i,

    // stage 3
    input  logic                      array_cnp_load_s3_i,
    input  logic         [NORM_W-1:0] array_cnp_norm_s3_i,
    input  logic         [ SLOTS-1:0] array_cnp_active_s3_i,
    output check_state_t              cnp_array_state_s3_o,

    // stage 4
    output delta_t [SLOTS-1:0] cnp_array_delta_s4_o
);

  // Search keys carry an inactive flag above the 7-bit magnitude. An inactive edge is all ones,
  // so it loses every compare and still reads as 127 once the flag is dropped.
  localparam int unsigned KEY_W = QMAG_W + 1;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;
  localparam int unsigned ABS_W = POST_W;
  localparam int unsigned SUM_W = POST_W + 1;
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUPS = (SLOTS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned LEAVES = GROUPS * GROUP_SIZE;
  localparam int unsigned NORM_FRAC_W = 4;
  localparam int unsigned PRODUCT_W = QMAG_W + NORM_W;
  localparam int unsigned SCALED_W = PRODUCT_W - NORM_FRAC_W;

  typedef struct packed {
    logic [SLOT_W-1:0] index;
    logic [KEY_W-1:0]  min2;
    logic [KEY_W-1:0]  min1;
  } search_t;

  typedef search_t [GROUP_SIZE-1:0] search_set_t;

  localparam search_t SEARCH_NONE = '{index: '0, min2: KEY_NONE, min1: KEY_NONE};

  if (GROUPS > GROUP_SIZE) begin : g_slots_unsupported
    $error("imb_cnp: the search takes at most 16 slots");
  end

  // Minimum and second minimum of four partial searches with every compare in one level.
  // Candidate a precedes b when its min1 is smaller, or equal with a < b, so exactly one
  // candidate wins and ties go to the lower slots.
  function automatic search_t select(search_set_t candidate);
    logic    [GROUP_SIZE-1:0][GROUP_SIZE-1:0] precedes;
    logic    [GROUP_SIZE-1:0][GROUP_SIZE-1:0] second_first;
    logic    [GROUP_SIZE-1:0]                 winner;
    logic    [     KEY_W-1:0]                 second;
    logic                                     own_second;
    logic                                     other_second;
    search_t                                  result;

    for (int a = 0; a < GROUP_SIZE; a++) begin
      for (int b = 0; b < GROUP_SIZE; b++) begin
        if (a < b) begin
          precedes[a][b] = candidate[a].min1 <= candidate[b].min1;
        end else if (a > b) begin
          precedes[a][b] = candidate[a].min1 < candidate[b].min1;
        end else begin
          precedes[a][b] = 1'b1;
        end
        second_first[a][b] = candidate[a].min2 <= candidate[b].min1;
      end
    end

    result = '0;
    for (int a = 0; a < GROUP_SIZE; a++) begin
      winner[a] = &precedes[a];
      if (winner[a]) begin
        result.min1  = result.min1 | candidate[a].min1;
        result.index = result.index | candidate[a].index;
      end
    end

    // second minimum for each possible winner
    for (int w = 0; w < GROUP_SIZE; w++) begin
      second = '0;
      own_second = 1'b1;
      for (int b = 0; b < GROUP_SIZE; b++) begin
        if (b != w) begin
          own_second = own_second & second_first[w][b];
        end
      end
      if (own_second) begin
        second = second | candidate[w].min2;
      end
      for (int b = 0; b < GROUP_SIZE; b++) begin
        if (b != w) begin
          other_second = !second_first[w][b];
          for (int c = 0; c < GROUP_SIZE; c++) begin
            if ((c != w) && (c != b)) begin
              other_second = other_second & precedes[b][c];
            end
          end
          if (other_second) begin
            second = second | candidate[b].min1;
          end
        end
      end
      if (winner[w]) begin
        result.min2 = result.min2 | second;
      end
    end
    return result;
  endfunction

  // stored message of one edge
  function automatic delta_t message(logic sign, logic [MAG_W-1:0] magnitude);
    delta_t value;
    value = DELTA_W'(magnitude);
    return sign ? -value : value;
  endfunction

  // The product is written as one row per bit of the factor. A multiplier
  // would recode the factor once for all 64 lanes, which puts the recoding and
  // two more fan-out trees behind the factor register.
  function automatic logic [MAG_W-1:0] normalize(logic [QMAG_W-1:0] magnitude,
                                                 logic [NORM_W-1:0] alpha);
    logic [PRODUCT_W-1:0] product;
    logic [ SCALED_W-1:0] scaled;
    product = '0;
    for (int factor_bit = 0; factor_bit < NORM_W; factor_bit++) begin
      product = product + ((PRODUCT_W'(magnitude) << factor_bit) & {PRODUCT_W{alpha[factor_bit]}});
    end
    scaled = SCALED_W'(product >> NORM_FRAC_W);
    return (scaled > SCALED_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : scaled[MAG_W-1:0];
  endfunction

  logic         [ SLOTS-1:0][ ABS_W-1:0] post_abs_s2;
  logic         [ SLOTS-1:0][ MAG_W-1:0] old_magnitude_s2;
  logic         [ SLOTS-1:0]             q_sign_s2;
  logic         [ SLOTS-1:0][QMAG_W-1:0] q_mag_s2;
  search_t      [LEAVES-1:0]             leaf_s2;
  search_t      [GROUPS-1:0]             group_s2;
  logic                                  parity_s2;

  search_t      [GROUPS-1:0]             group_s3_q;
  logic         [ SLOTS-1:0]             q_sign_s3_q;
  logic                                  parity_s3_q;
  check_state_t                          state_old_s3_q;

  search_set_t                           group_set_s3;
  search_t                               search_s3;
  logic         [ MAG_W-1:0]             norm_min1_s3;
  logic         [ MAG_W-1:0]             norm_min2_s3;
  logic         [ SLOTS-1:0]             sign_new_s3;
  delta_t       [ SLOTS-1:0]             delta_s3;

  delta_t       [ SLOTS-1:0]             delta_s4_q;

  // Q = P - R_old in sign and magnitude
  // |P| is formed while the check state is still being read, which leaves one carry chain
  // between the state and |Q|.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic             post_neg;
      logic             old_neg;
      logic [SUM_W-1:0] sum;
      logic [SUM_W-1:0] difference;
      logic [SUM_W-1:0] reverse;
      logic [SUM_W-1:0] q_abs;
      logic             q_neg;

      post_neg = array_cnp_post_s2_i[slot][POST_W-1];
      post_abs_s2[slot] = post_neg ? ABS_W'(-array_cnp_post_s2_i[slot])
                                   : ABS_W'(array_cnp_post_s2_i[slot]);
      old_neg = array_cnp_state_s2_i.signs[slot];
      old_magnitude_s2[slot] = (array_cnp_state_s2_i.index == SLOT_W'(slot))
                               ? array_cnp_state_s2_i.min2 : array_cnp_state_s2_i.min1;

      sum = SUM_W'(post_abs_s2[slot]) + SUM_W'(old_magnitude_s2[slot]);
      difference = SUM_W'(post_abs_s2[slot]) - SUM_W'(old_magnitude_s2[slot]);
      reverse = SUM_W'(old_magnitude_s2[slot]) - SUM_W'(post_abs_s2[slot]);

      if (post_neg != old_neg) begin
        q_abs = sum;
        q_neg = post_neg;
      end else if (!difference[SUM_W-1]) begin
        q_abs = difference;
        q_neg = post_neg;
      end else begin
        q_abs = reverse;
        q_neg = !post_neg;
      end

      q_sign_s2[slot] = q_neg && (q_abs != '0);
      q_mag_s2[slot]  = (q_abs > SUM_W'(QMAG_MAX)) ? QMAG_W'(QMAG_MAX) : q_abs[QMAG_W-1:0];
    end
  end

  // syndrome bit and signs of the active edges
  always_comb begin
    parity_s2 = array_cnp_syndrome_s2_i;
    for (int slot = 0; slot < SLOTS; slot++) begin
      parity_s2 = parity_s2 ^ (array_cnp_active_s2_i[slot] & q_sign_s2[slot]);
    end
  end

  // search within groups of four slots
  always_comb begin
    for (int slot = 0; slot < LEAVES; slot++) begin
      leaf_s2[slot] = SEARCH_NONE;
      if (slot < SLOTS) begin
        leaf_s2[slot].index = SLOT_W'(slot);
        if (array_cnp_active_s2_i[slot]) begin
          leaf_s2[slot].min1 = {1'b0, q_mag_s2[slot]};
        end
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_s2[group] = select(leaf_s2[GROUP_SIZE*group+:GROUP_SIZE]);
    end
  end

  // stage 3 registers
  always_ff @(posedge clk_i) begin
    if (array_cnp_load_s2_i) begin
      group_s3_q <= group_s2;
      q_sign_s3_q <= q_sign_s2;
      parity_s3_q <= parity_s2;
      state_old_s3_q <= array_cnp_state_s2_i;
    end
  end

  // search across groups
  always_comb begin
    for (int group = 0; group < GROUP_SIZE; group++) begin
      group_set_s3[group] = SEARCH_NONE;
    end
    group_set_s3[GROUPS-1:0] = group_s3_q;
    search_s3 = select(group_set_s3);
  end

  // normalization
  assign norm_min1_s3 = normalize(search_s3.min1[QMAG_W-1:0], array_cnp_norm_s3_i);
  assign norm_min2_s3 = normalize(search_s3.min2[QMAG_W-1:0], array_cnp_norm_s3_i);

  // new messages and deltas
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [MAG_W-1:0] new_magnitude;
      logic [MAG_W-1:0] old_magnitude;
      new_magnitude = (search_s3.index == SLOT_W'(slot)) ? norm_min2_s3 : norm_min1_s3;
      old_magnitude = (state_old_s3_q.index == SLOT_W'(slot)) ? state_old_s3_q.min2
                                                               : state_old_s3_q.min1;
      sign_new_s3[slot] = parity_s3_q ^ q_sign_s3_q[slot];
      delta_s3[slot] = '0;
      if (array_cnp_active_s3_i[slot]) begin
        delta_s3[slot] = message(sign_new_s3[slot], new_magnitude) -
            message(state_old_s3_q.signs[slot], old_magnitude);
      end
    end
  end

  // new check state
  always_comb begin
    cnp_array_state_s3_o.min1  = norm_min1_s3;
    cnp_array_state_s3_o.min2  = norm_min2_s3;
    cnp_array_state_s3_o.index = search_s3.index;
    cnp_array_state_s3_o.signs = sign_new_s3 & array_cnp_active_s3_i;
  end

  // stage 4 registers
  always_ff @(posedge clk_i) begin
    if (array_cnp_load_s3_i) begin
      delta_s4_q <= delta_s3;
    end
  end

  assign cnp_array_delta_s4_o = delta_s4_q;

endmodule
