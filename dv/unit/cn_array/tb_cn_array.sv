module tb_cn_array;

  import imb_pkg::*;

  localparam longint unsigned LATENCY = 2;
  localparam longint unsigned SPACING = longint'(PIPE_DEPTH);
  localparam int unsigned RANDOM_JOBS = (Z_MAX > 8) ? 500 : 1500;
  localparam int unsigned DETAIL_LIMIT = 5;
  localparam int unsigned DETAIL_LANES = 4;
  localparam int unsigned ALPHA_MAX = 16;
  localparam int signed MAG_LIMIT = QMAG_MAX;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;

  typedef post_word_t [SLOTS-1:0] slot_word_t;
  typedef delta_word_t [SLOTS-1:0] slot_delta_t;

  typedef struct {
    int unsigned serial;
    longint unsigned due;
    int unsigned layer;
    int unsigned alpha;
    int unsigned size;
    logic [SLOTS-1:0] slots;
    lane_mask_t lanes;
    logic [PERM_SLOTS-1:0] perm;
    lane_mask_t [PERM_SLOTS-1:0] perm_lanes;
    lane_mask_t syndrome;
    bit state_valid;
    slot_word_t word;
    slot_delta_t old_message;
    slot_delta_t expected;
  } issue_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  int unsigned checks = 0;
  int unsigned mismatches = 0;
  int unsigned seed = 1;
  int unsigned issues = 0;
  string test_name = "reset";

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $error("watchdog: still running after %0d cycles in %s", cycle, test_name);
      $display("FAIL checks=%0d mismatches=%0d (watchdog)", checks, mismatches + 1);
      $fatal(1);
    end
  end

  // design under test
  logic        [NORM_W-1:0] norm;
  logic                     clear;
  logic                     valid_s2;
  logic        [ ROW_W-1:0] layer_s2;
  logic        [ SLOTS-1:0] slot_valid_s2;
  lane_mask_t               lane_valid_s2;
  logic [PERM_SLOTS-1:0]    perm_s2;
  lane_mask_t [PERM_SLOTS-1:0] perm_active_s2;
  // permutation slots of the layers of the current job, none unless a test sets them
  logic [PERM_SLOTS-1:0]    layer_perm[MB_MAX];
  lane_mask_t [PERM_SLOTS-1:0] layer_perm_lanes[MB_MAX];
  lane_mask_t               syndrome_s2;
  slot_word_t               word_s2;
  logic                     valid_s4;
  slot_delta_t              delta_s4;

  imb_cn_array u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .norm_i                 (norm),
      .core_cn_clear_i        (clear),
      .core_cn_valid_s2_i     (valid_s2),
      .core_cn_layer_s2_i     (layer_s2),
      .core_cn_slot_valid_s2_i(slot_valid_s2),
      .core_cn_lane_valid_s2_i(lane_valid_s2),
      .core_cn_perm_s2_i      (perm_s2),
      .core_cn_perm_active_s2_i(perm_active_s2),
      .core_cn_syndrome_s2_i  (syndrome_s2),
      .shift_cn_word_s2_i     (word_s2),
      .cn_core_valid_s4_o     (valid_s4),
      .cn_core_delta_s4_o     (delta_s4)
  );

  bind imb_cn_array imb_cn_array_sva u_cn_array_sva (.*);

  // reference check state, one entry per layer and check lane
  bit state_valid[MB_MAX];
  int state_min1[MB_MAX][Z_MAX];
  int state_min2[MB_MAX][Z_MAX];
  int state_index[MB_MAX][Z_MAX];
  bit state_sign[MB_MAX][Z_MAX][SLOTS];

  issue_t pending[$];
  longint unsigned last_issue[MB_MAX];
  int unsigned alpha = int'(NORM_RESET);
  int unsigned size = Z_MAX;

  function automatic int clamp(int value);
    if (value > MAG_LIMIT) return MAG_LIMIT;
    if (value < -MAG_LIMIT) return -MAG_LIMIT;
    return value;
  endfunction

  function automatic int normalize(int magnitude, int unsigned factor);
    int scaled = (magnitude * int'(factor)) >>> 4;
    return (scaled > int'(MAG_MAX)) ? int'(MAG_MAX) : scaled;
  endfunction

  function automatic int old_message(int unsigned layer, int unsigned lane, int unsigned slot);
    int magnitude;
    if (!state_valid[layer]) return 0;
    magnitude = (int'(slot) == state_index[layer][lane]) ? state_min2[layer][lane] :
        state_min1[layer][lane];
    return state_sign[layer][lane][slot] ? -magnitude : magnitude;
  endfunction

  function automatic lane_mask_t lane_mask(int unsigned lanes);
    lane_mask_t mask = '0;
    for (int unsigned lane = 0; lane < lanes; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  // min-sum update of one layer on the reference state
  function automatic void model_layer(ref issue_t item);
    int q[SLOTS];
    bit negative[SLOTS];
    bit active[SLOTS];
    int rold[SLOTS];
    bit new_sign[SLOTS];
    int min1;
    int min2;
    int index;
    bit found;
    bit parity;
    int n1;
    int n2;
    int magnitude;
    int message;

    item.state_valid = state_valid[item.layer];
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      min1   = MAG_LIMIT;
      min2   = MAG_LIMIT;
      index  = 0;
      found  = 1'b0;
      parity = item.syndrome[lane];

      // extrinsic values and first minimum
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        active[slot] = item.slots[slot] && item.lanes[lane];
        if (slot >= PERM_FIRST_SLOT && item.perm[slot-PERM_FIRST_SLOT]) begin
          active[slot] = item.perm_lanes[slot-PERM_FIRST_SLOT][lane];
        end
        rold[slot] = old_message(item.layer, lane, slot);
        q[slot] = clamp(int'($signed(item.word[slot][lane])) - rold[slot]);
        negative[slot] = (q[slot] < 0);
        if (negative[slot]) q[slot] = -q[slot];
        item.old_message[slot][lane] = delta_t'(rold[slot]);
        if (active[slot]) begin
          parity ^= negative[slot];
          if (!found || q[slot] < min1) begin
            min1  = q[slot];
            index = slot;
            found = 1'b1;
          end
        end
      end

      // second minimum excludes the index edge only
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (active[slot] && int'(slot) != index && q[slot] < min2) min2 = q[slot];
      end

      n1 = normalize(min1, item.alpha);
      n2 = normalize(min2, item.alpha);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (active[slot]) begin
          new_sign[slot] = parity ^ negative[slot];
          magnitude = (int'(slot) == index) ? n2 : n1;
          message = new_sign[slot] ? -magnitude : magnitude;
          item.expected[slot][lane] = delta_t'(message - rold[slot]);
        end else begin
          new_sign[slot] = 1'b0;
          item.expected[slot][lane] = '0;
        end
      end

      state_min1[item.layer][lane]  = n1;
      state_min2[item.layer][lane]  = n2;
      state_index[item.layer][lane] = index;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        state_sign[item.layer][lane][slot] = new_sign[slot];
      end
    end
    state_valid[item.layer] = 1'b1;
  endfunction

  task automatic report_issue(issue_t item);
    int unsigned shown = 0;
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) begin
      $display("cn array mismatch in %s: issue %0d layer %0d alpha %0d z %0d slots %b state %s",
               test_name, item.serial, item.layer, item.alpha, item.size, item.slots,
               item.state_valid ? "valid" : "invalid");
      for (int unsigned lane = 0; lane < Z_MAX && shown < DETAIL_LANES; lane++) begin
        bit lane_bad = 1'b0;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (delta_s4[slot][lane] !== item.expected[slot][lane]) lane_bad = 1'b1;
        end
        if (lane_bad) begin
          shown++;
          $display("  lane %0d active %0d syndrome %0d", lane, item.lanes[lane],
                   item.syndrome[lane]);
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            $display("    slot %0d active %0d P %0d R_old %0d expected dR %0d seen dR %0d", slot,
                     item.slots[slot], $signed(item.word[slot][lane]),
                     $signed(item.old_message[slot][lane]), $signed(item.expected[slot][lane]),
                     $signed(delta_s4[slot][lane]));
          end
        end
      end
    end
    $error("cn array delta mismatch in %s, issue %0d", test_name, item.serial);
  endtask

  task automatic report_valid(string text);
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) $display("cn array valid mismatch in %s: %s", test_name, text);
    $error("cn array valid mismatch in %s", test_name);
  endtask

  // stage 4 outputs against the queue of issued layers
  task automatic check_outputs();
    checks++;
    if (pending.size() > 0 && pending[0].due == cycle) begin
      issue_t item = pending.pop_front();
      if (valid_s4 !== 1'b1) begin
        report_valid($sformatf("issue %0d missing at cycle %0d", item.serial, cycle));
      end else begin
        checks++;
        if (delta_s4 !== item.expected) report_issue(item);
      end
    end else if (valid_s4 !== 1'b0) begin
      report_valid($sformatf("unexpected valid at cycle %0d", cycle));
    end
  endtask

  // bubble inputs carry garbage
  task automatic scramble_inputs();
    valid_s2 = 1'b0;
    layer_s2 = ROW_W'($urandom);
    slot_valid_s2 = SLOTS'($urandom);
    perm_s2 = PERM_SLOTS'($urandom);
    for (int unsigned k = 0; k < PERM_SLOTS; k++) perm_active_s2[k] = lane_mask_t'({$urandom, $urandom});
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      lane_valid_s2[lane] = 1'($urandom);
      syndrome_s2[lane]   = 1'($urandom);
      for (int unsigned slot = 0; slot < SLOTS; slot++) word_s2[slot][lane] = post_t'($urandom);
    end
  endtask

  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    check_outputs();
    scramble_inputs();
    clear = 1'b0;
  endtask

  task automatic idle(int unsigned count);
    repeat (count) tick();
  endtask

  task automatic drain();
    while (pending.size() > 0) tick();
    idle(1);
  endtask

  // the factor and the clear change only with the pipeline empty, as at a job start
  task automatic start_job(string name, int unsigned factor, int unsigned lanes);
    drain();
    test_name = name;
    alpha = factor;
    size = lanes;
    norm = NORM_W'(factor);
    idle(1);
    clear = 1'b1;
    for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
      state_valid[layer] = 1'b0;
      layer_perm[layer] = '0;
      layer_perm_lanes[layer] = '0;
    end
    tick();
  endtask

  task automatic wait_eligible(int unsigned layer);
    while (cycle < last_issue[layer] + SPACING) tick();
  endtask

  task automatic issue(int unsigned layer, logic [SLOTS-1:0] slots, lane_mask_t syndrome,
                       slot_word_t word);
    issue_t item;
    wait_eligible(layer);
    item.serial = issues++;
    item.due = cycle + LATENCY;
    item.layer = layer;
    item.alpha = alpha;
    item.size = size;
    item.slots = slots;
    item.lanes = lane_mask(size);
    item.perm = layer_perm[layer];
    item.perm_lanes = layer_perm_lanes[layer];
    item.syndrome = syndrome;
    item.word = word;
    model_layer(item);
    pending.push_back(item);
    last_issue[layer] = cycle;

    valid_s2 = 1'b1;
    layer_s2 = ROW_W'(layer);
    slot_valid_s2 = slots;
    lane_valid_s2 = item.lanes;
    perm_s2 = item.perm;
    perm_active_s2 = item.perm_lanes;
    syndrome_s2 = syndrome;
    word_s2 = word;
    tick();
  endtask

  // posterior values for active edges
  function automatic int pick_value(int unsigned mode, int rold);
    int extreme = int'($urandom_range(127, 118));
    case (mode)
      0: return $urandom_range(254) - 127;
      1: return $urandom_range(8) - 4;
      2: return ($urandom_range(1) != 0) ? extreme : -extreme;
      3: return clamp(rold + int'($urandom_range(6)) - 3);
      default: return (rold > 0) ? -int'($urandom_range(127, 90)) : int'($urandom_range(127, 90));
    endcase
  endfunction

  function automatic slot_word_t random_word(int unsigned layer, logic [SLOTS-1:0] slots);
    slot_word_t word;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      int unsigned mode = $urandom_range(4);
      for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
        if (slots[slot] && lane < size) begin
          word[slot][lane] = post_t'(pick_value(mode, old_message(layer, lane, slot)));
        end else begin
          word[slot][lane] = post_t'($urandom);
        end
      end
    end
    return word;
  endfunction

  function automatic lane_mask_t random_syndrome();
    lane_mask_t syndrome;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) syndrome[lane] = 1'($urandom);
    return syndrome;
  endfunction

  function automatic logic [SLOTS-1:0] random_slots();
    logic [SLOTS-1:0] slots = '0;
    int unsigned kind = $urandom_range(9);
    if (kind <= 1) begin
      slots = '1;
    end else if (kind == 2) begin
      slots[$urandom_range(SLOTS-1)] = 1'b1;
    end else if (kind == 3 && $urandom_range(3) == 0) begin
      slots = '0;
    end else begin
      slots = SLOTS'($urandom);
    end
    return slots;
  endfunction

  function automatic int unsigned random_size();
    int unsigned kind = $urandom_range(9);
    if (kind <= 2) return Z_MAX;
    if (kind == 3) return 2;
    return $urandom_range(Z_MAX, 2);
  endfunction

  // fixed values on lane 0
  task automatic issue_values(int unsigned layer, logic [SLOTS-1:0] slots, lane_mask_t syndrome,
                              int values[SLOTS]);
    slot_word_t word = random_word(layer, slots);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      word[slot][0] = post_t'(values[slot]);
    end
    issue(layer, slots, syndrome, word);
  endtask

  // known answers of the reference itself
  task automatic check_model_value(issue_t item, int unsigned slot, int value);
    checks++;
    if (int'($signed(item.expected[slot][0])) != value) begin
      mismatches++;
      $display("reference self-check in %s: slot %0d expected %0d, reference gives %0d", test_name,
               slot, value, $signed(item.expected[slot][0]));
      $error("reference self-check failed");
    end
  endtask

  task automatic test_known_answers();
    int values[SLOTS];
    logic [SLOTS-1:0] slots = SLOTS'(3'b111);

    start_job("known answers", 16, Z_MAX);
    values = '{default: 0};
    values[0] = 10;
    values[1] = -3;
    values[2] = 7;
    issue_values(0, slots, '0, values);
    check_model_value(pending[$], 0, -3);
    check_model_value(pending[$], 1, 7);
    check_model_value(pending[$], 2, -3);
    check_model_value(pending[$], 3, 0);

    start_job("known answers", 12, Z_MAX);
    values[0] = -50;
    values[1] = 40;
    values[2] = 100;
    issue_values(0, slots, lane_mask_t'(1), values);
    check_model_value(pending[$], 0, -30);
    check_model_value(pending[$], 1, 31);
    check_model_value(pending[$], 2, 30);
    issue_values(0, slots, lane_mask_t'(1), values);
    check_model_value(pending[$], 0, 24);
    check_model_value(pending[$], 1, -16);
    check_model_value(pending[$], 2, -24);
  endtask

  // first layers after reset see invalid state without a clear
  task automatic test_after_reset();
    test_name = "first pass after reset";
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
        issue(layer, '1, random_syndrome(), random_word(layer, '1));
      end
    end
  endtask

  // ties, equal magnitudes and zero extrinsic values
  task automatic test_ties();
    slot_word_t word;
    for (int unsigned job = 0; job < 8; job++) begin
      start_job("ties and equal inputs", (job < 4) ? 16 : $urandom_range(ALPHA_MAX, 1), Z_MAX);
      for (int unsigned pass = 0; pass < 3; pass++) begin
        for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
          for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
            int unsigned kind = $urandom_range(5);
            int base = $urandom_range(12);
            int levels[6] = '{0, 1, 5, 31, 64, 127};
            int magnitude = levels[$urandom_range(5)];
            int position = $urandom_range(SLOTS - 1);
            for (int unsigned slot = 0; slot < SLOTS; slot++) begin
              int rold = old_message(layer, lane, slot);
              int value;
              case (kind)
                0: value = ($urandom_range(1) != 0) ? magnitude : -magnitude;
                1: value = (slot == position || slot == (position + 1) % SLOTS) ? base : base + 4;
                2: value = (slot == position) ? base : base + 3;
                3: value = 0;
                4: value = rold;
                default: value = rold + int'($urandom_range(2)) - 1;
              endcase
              // signs on the tie values spread the sign product
              if (kind <= 2) begin
                if (kind != 0 && $urandom_range(1) != 0) value = -value;
                value = value + rold;
              end
              word[slot][lane] = post_t'(clamp(value));
            end
          end
          issue(layer, '1, random_syndrome(), word);
        end
      end
    end
  endtask

  // extrinsic values beyond the posterior range clamp to 127
  task automatic test_saturation();
    slot_word_t  word;
    int unsigned factors[8] = '{16, 1, 2, 3, 4, 16, 5, 8};
    for (int unsigned job = 0; job < 8; job++) begin
      start_job("extrinsic saturation", factors[job], Z_MAX);
      for (int unsigned pass = 0; pass < 4; pass++) begin
        for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
          for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
            // equal signs in the first pass let every edge of a lane clamp on the same side later
            int unsigned lane_kind = $urandom_range(8);
            bit lane_negative = 1'($urandom);
            for (int unsigned slot = 0; slot < SLOTS; slot++) begin
              int rold = old_message(layer, lane, slot);
              int away = (rold >= 0) ? -1 : 1;
              int value;
              int unsigned kind = (lane_kind <= 4) ? lane_kind : $urandom_range(4);
              int big = int'($urandom_range(127, 100));
              bit negative = (lane_kind <= 4) ? lane_negative : 1'($urandom);
              case ((pass == 0) ? 0 : kind)
                0: value = negative ? -big : big;
                1: value = away * 127;
                2: value = rold + away * 128;
                3: value = rold + away * 127;
                default: value = rold + away * int'($urandom_range(127, 120));
              endcase
              word[slot][lane] = post_t'(clamp(value));
            end
          end
          issue(layer, '1, random_syndrome(), word);
        end
      end
    end
  endtask

  // every factor over the whole magnitude range
  task automatic test_normalization();
    slot_word_t  word;
    int unsigned issues_per_job = 2 * ((QMAG_MAX + Z_MAX) / Z_MAX);
    for (int unsigned factor = 1; factor <= ALPHA_MAX; factor++) begin
      start_job("normalization", factor, Z_MAX);
      for (int unsigned step = 0; step < issues_per_job; step++) begin
        int unsigned layer = step % MB_MAX;
        logic [SLOTS-1:0] slots = (step % 2 == 0) ? SLOTS'(2'b11) : '1;
        for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
          int unsigned value = (step / 2) * Z_MAX + lane;
          int first = int'(value % (QMAG_MAX + 1));
          int second = int'((value * 53 + 17) % (QMAG_MAX + 1));
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            int rold = old_message(layer, lane, slot);
            int target = (slot == 0) ? first : (slot == 1) ? second : QMAG_MAX;
            if ($urandom_range(1) != 0) target = -target;
            word[slot][lane] = post_t'(clamp(target + rold));
          end
        end
        issue(layer, slots, random_syndrome(), word);
      end
    end
  endtask

  // one and zero active edges, inactive slots and lanes that would win the search
  task automatic test_inactive();
    slot_word_t word;
    for (int unsigned job = 0; job < 12; job++) begin
      logic [SLOTS-1:0] layer_slots[MB_MAX];
      int unsigned factor = (job < 3) ? job + 1 : $urandom_range(ALPHA_MAX, 1);
      int unsigned lanes = (job % 3 == 0) ? Z_MAX : $urandom_range(Z_MAX, 2);
      start_job("missing minima and inactive edges", factor, lanes);
      for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
        layer_slots[layer] = '0;
        case ((job + layer) % 3)
          0: layer_slots[layer][(job+layer)%SLOTS] = 1'b1;
          1: layer_slots[layer] = '0;
          default: layer_slots[layer] = SLOTS'($urandom) & ~SLOTS'(1 << (job % SLOTS));
        endcase
      end
      for (int unsigned pass = 0; pass < 3; pass++) begin
        for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
          word = random_word(layer, layer_slots[layer]);
          for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
            for (int unsigned slot = 0; slot < SLOTS; slot++) begin
              int unsigned kind = $urandom_range(3);
              if (!layer_slots[layer][slot] || lane >= size) begin
                case (kind)
                  0: word[slot][lane] = '0;
                  1: word[slot][lane] = post_t'(-128);
                  2: word[slot][lane] = post_t'(-1);
                  default: word[slot][lane] = post_t'($urandom);
                endcase
              end
            end
          end
          issue(layer, layer_slots[layer], ~lane_mask_t'(0), word);
        end
      end
    end
  endtask

  // syndrome bit flips every new sign
  task automatic test_syndrome();
    slot_word_t word;
    lane_mask_t patterns[3];
    patterns[0] = '0;
    patterns[1] = '1;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) patterns[2][lane] = lane[0];
    for (int unsigned job = 0; job < 3; job++) begin
      start_job("syndrome bit", $urandom_range(ALPHA_MAX, 1), Z_MAX);
      word = random_word(0, '1);
      for (int unsigned pass = 0; pass < 3; pass++) begin
        for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
          issue(layer, '1, patterns[(pass+layer+job)%3], word);
        end
      end
    end
  endtask

  // permutation slots: their own lane masks below z, next to circulant and empty positions
  task automatic test_permutation();
    logic [SLOTS-1:0] layer_slots[MB_MAX];
    for (int unsigned job = 0; job < 24; job++) begin
      start_job("permutation slots", $urandom_range(ALPHA_MAX, 1), random_size());
      for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
        layer_slots[layer] = random_slots();
        for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
          layer_perm[layer][k] = ($urandom_range(3) != 0);
          layer_perm_lanes[layer][k] = lane_mask_t'({$urandom, $urandom}) & lane_mask(size);
          if ($urandom_range(4) == 0) layer_perm_lanes[layer][k] = lane_mask(size);
        end
      end
      for (int unsigned pass = 0; pass < 4; pass++) begin
        for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
          slot_word_t word = random_word(layer, '1);
          issue(layer, layer_slots[layer], random_syndrome(), word);
        end
      end
    end
  endtask

  // random jobs with the spacing rule of the scheduler
  task automatic random_job();
    logic [SLOTS-1:0] layer_slots[MB_MAX];
    bit issued[MB_MAX];
    int unsigned layers = $urandom_range(MB_MAX, 1);
    int unsigned passes = $urandom_range(6, 1);
    int unsigned bubble_rate = ($urandom_range(2) == 0) ? 0 : $urandom_range(40);
    int unsigned candidates[$];

    start_job("random layers", $urandom_range(ALPHA_MAX, 1), random_size());
    for (int unsigned layer = 0; layer < MB_MAX; layer++) layer_slots[layer] = random_slots();

    for (int unsigned pass = 0; pass < passes; pass++) begin
      int unsigned remaining = layers;
      for (int unsigned layer = 0; layer < MB_MAX; layer++) issued[layer] = 1'b0;
      while (remaining > 0) begin
        candidates.delete();
        for (int unsigned layer = 0; layer < layers; layer++) begin
          if (!issued[layer] && cycle >= last_issue[layer] + SPACING) candidates.push_back(layer);
        end
        if (candidates.size() == 0 || $urandom_range(99) < bubble_rate) begin
          tick();
        end else begin
          int unsigned layer = candidates[$urandom_range(candidates.size()-1)];
          slot_word_t  word = random_word(layer, layer_slots[layer]);
          issue(layer, layer_slots[layer], random_syndrome(), word);
          issued[layer] = 1'b1;
          remaining--;
        end
      end
    end
  endtask

  // reset with layers in flight, then an issue in the first cycle after it
  task automatic test_reset_in_traffic();
    start_job("reset in traffic", $urandom_range(ALPHA_MAX, 1), Z_MAX);
    for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
      issue(layer, '1, random_syndrome(), random_word(layer, '1));
    end
    rst_n = 1'b0;
    pending.delete();
    for (int unsigned layer = 0; layer < MB_MAX; layer++) state_valid[layer] = 1'b0;
    idle(3);
    rst_n = 1'b1;
    test_name = "first cycle after reset";
    for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
      issue(layer, '1, random_syndrome(), random_word(layer, '1));
    end
    for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
      issue(layer, '1, random_syndrome(), random_word(layer, '1));
    end
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    $display("INFO: %0t: test unit_cn_array, seed %0d", $time, seed);

    norm  = NORM_RESET;
    clear = 1'b0;
    scramble_inputs();
    for (int unsigned layer = 0; layer < MB_MAX; layer++) begin
      state_valid[layer] = 1'b0;
      last_issue[layer]  = 0;
      layer_perm[layer]  = '0;
      layer_perm_lanes[layer] = '0;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_after_reset();
    test_known_answers();
    test_ties();
    test_saturation();
    test_normalization();
    test_inactive();
    test_permutation();
    test_syndrome();
    test_reset_in_traffic();
    for (int unsigned job = 0; job < RANDOM_JOBS; job++) random_job();
    drain();

    if (mismatches == 0) begin
      $display("PASS checks=%0d mismatches=0 layers=%0d cycles=%0d", checks, issues, cycle);
    end else begin
      $display("FAIL checks=%0d mismatches=%0d layers=%0d cycles=%0d", checks, mismatches, issues,
               cycle);
      // a raised error limit leaves the exit status at 0 after $finish
      $fatal(1);
    end
    $finish;
  end

endmodule
