module imb_osd_threshold
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       core_osd_tap_clear_i,
    input logic       core_osd_tap_valid_i,
    input lane_mask_t core_osd_lane_valid_i,

    input  osd_word_keys_t                   select_threshold_key_s1_i,
    output logic                             threshold_select_tap_s1_o,
    output lane_mask_t                       threshold_select_fresh_s1_o,
    output logic                             threshold_select_tap_s2_o,
    output logic           [OSD_COUNT_W-1:0] threshold_select_kept_s2_o,
    input  osd_word_keys_t                   select_threshold_key_s2_i,

    input  osd_key_store_t    select_threshold_store_i,
    output osd_store_update_t threshold_select_update_s3_o,

    input logic               select_threshold_start_i,
    input logic [OSD_K_W-1:0] select_threshold_k_i,

    output osd_threshold_t threshold_select_threshold_o
);

  // keys split into a coarse bin and a fine value within it
  localparam int unsigned BIN_W = 4;
  localparam int unsigned FINE_W = OSD_KEY_W - BIN_W;
  localparam int unsigned BINS = 1 << BIN_W;
  localparam int unsigned FINES = 1 << FINE_W;
  localparam int unsigned COUNT_W = OSD_K_W;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned STORE_SKIP_W = (K_MAX > 1) ? $clog2(K_MAX) : 1;

  typedef logic [BIN_W:0] bin_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [Z_W-1:0] lane_count_t;
  typedef logic [OSD_COUNT_W-1:0] store_count_t;
  typedef store_count_t [K_MAX-1:0] store_prefix_t;

  typedef struct packed {
    logic valid;
    logic [STORE_SKIP_W-1:0] skip;
    osd_key_t key;
  } store_move_t;

  function automatic count_t saturated(input logic [COUNT_W:0] sum);
    return sum[COUNT_W] ? count_t'(COUNT_MAX) : sum[COUNT_W-1:0];
  endfunction

  function automatic lane_count_t lane_total(input lane_mask_t bits);
    lane_count_t [Z_MAX-1:0] level;
    for (int lane = 0; lane < Z_MAX; lane++) begin
      level[lane] = Z_W'(bits[lane]);
    end
    for (int width = Z_MAX; width > 1; width = (width + 1) / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
      if (width % 2 == 1) begin
        level[width/2] = level[width-1];
      end
    end
    return level[0];
  endfunction

  function automatic store_prefix_t store_prefix(input logic [K_MAX-1:0] bits);
    store_prefix_t counts;
    for (int slot = 0; slot < K_MAX; slot++) begin
      counts[slot] = OSD_COUNT_W'(bits[slot]);
    end
    for (int span = 1; span < K_MAX; span = span * 2) begin
      for (int slot = 0; slot < K_MAX; slot++) begin
        if ((slot / span) % 2 == 1) begin
          counts[slot] = counts[slot] + counts[(slot/span)*span-1];
        end
      end
    end
    return counts;
  endfunction

  // s1: coarse counters
  logic                       tap_s1_valid_q;
  lane_mask_t                 active_s1_q;
  count_t       [   BINS-1:0] coarse_q;
  count_t       [   BINS-1:0] coarse_next;
  bin_t                       crossing_next;
  store_count_t               kept_next;
  store_count_t               total_next;

  // s2: fine counts of the tapped word
  logic                       tap_s2_valid_q;
  lane_mask_t                 active_s2_q;
  bin_t                       crossing_s2_q;
  store_count_t               kept_s2_q;
  store_count_t               total_s2_q;
  lane_count_t  [  FINES-1:0] arrived_s2;

  // s3: key store and fine counters of the crossing bin
  logic                       tap_s3_valid_q;
  bin_t                       crossing_s3_q;
  store_count_t               kept_s3_q;
  store_count_t               total_s3_q;
  lane_count_t  [  FINES-1:0] arrived_s3_q;
  bin_t                       fine_bin_q;
  count_t       [  FINES-1:0] fine_q;
  count_t       [  FINES-1:0] fine_next;
  bin_t                       store_bin;
  count_t       [  FINES-1:0] store_fine;

  // threshold search
  bin_t                       search_bin_q;
  count_t                     search_base_q;
  logic         [OSD_K_W-1:0] search_k_q;
  logic                       search_count_q;
  count_t       [  FINES-1:0] search_fine_q;
  bin_t                       start_bin;
  count_t                     start_base;

  // a new confidence pass drops tapped words still in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_s1_valid_q <= 1'b0;
      tap_s2_valid_q <= 1'b0;
      tap_s3_valid_q <= 1'b0;
    end else begin
      tap_s1_valid_q <= core_osd_tap_valid_i;
      tap_s2_valid_q <= tap_s1_valid_q && !core_osd_tap_clear_i;
      tap_s3_valid_q <= tap_s2_valid_q && !core_osd_tap_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_osd_tap_valid_i) begin
      active_s1_q <= core_osd_lane_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_s1_valid_q) begin
      active_s2_q <= active_s1_q;
    end
  end

  assign threshold_select_tap_s1_o  = tap_s1_valid_q;
  assign threshold_select_tap_s2_o  = tap_s2_valid_q;
  assign threshold_select_kept_s2_o = kept_s2_q;

  // coarse counters, and the least bin that holds K_MAX keys
  always_comb begin
    crossing_next = bin_t'(BINS);
    for (int bin = BINS - 1; bin >= 0; bin--) begin
      lane_mask_t at_most;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        at_most[lane] = active_s1_q[lane]
                        && (bin_t'(select_threshold_key_s1_i.lane[lane][OSD_KEY_W-1:FINE_W]) <= bin_t'(bin));
      end
      coarse_next[bin] =
          saturated((COUNT_W + 1)'(coarse_q[bin]) + (COUNT_W + 1)'(lane_total(at_most)));
      if (coarse_next[bin] >= count_t'(K_MAX)) begin
        crossing_next = bin_t'(bin);
      end
    end
    kept_next  = '0;
    total_next = '0;
    for (int bin = 1; bin <= BINS; bin++) begin
      if (crossing_next == bin_t'(bin)) begin
        kept_next  = OSD_COUNT_W'(coarse_q[bin-1]);
        total_next = OSD_COUNT_W'(coarse_next[bin-1]);
      end
    end
    for (int lane = 0; lane < Z_MAX; lane++) begin
      threshold_select_fresh_s1_o[lane] = active_s1_q[lane]
          && (bin_t'(select_threshold_key_s1_i.lane[lane][OSD_KEY_W-1:FINE_W]) < crossing_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coarse_q <= '0;
      crossing_s2_q <= bin_t'(BINS);
      kept_s2_q <= '0;
      total_s2_q <= '0;
    end else if (core_osd_tap_clear_i) begin
      coarse_q <= '0;
      crossing_s2_q <= bin_t'(BINS);
      kept_s2_q <= '0;
      total_s2_q <= '0;
    end else if (tap_s1_valid_q) begin
      coarse_q <= coarse_next;
      crossing_s2_q <= crossing_next;
      kept_s2_q <= kept_next;
      total_s2_q <= total_next;
    end
  end

  // tapped keys in the crossing bin, at or below each fine value
  always_comb begin
    for (int fine = 0; fine < FINES; fine++) begin
      lane_mask_t matched;
      for (int lane = 0; lane < Z_MAX; lane++) begin
        matched[lane] = active_s2_q[lane]
                        && (bin_t'(select_threshold_key_s2_i.lane[lane][OSD_KEY_W-1:FINE_W]) == crossing_s2_q)
                        && (select_threshold_key_s2_i.lane[lane][FINE_W-1:0] <= FINE_W'(fine));
      end
      arrived_s2[fine] = lane_total(matched);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_s3_q <= bin_t'(BINS);
      kept_s3_q <= '0;
      total_s3_q <= '0;
    end else if (tap_s2_valid_q) begin
      crossing_s3_q <= crossing_s2_q;
      kept_s3_q <= kept_s2_q;
      total_s3_q <= total_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_s2_valid_q) begin
      arrived_s3_q <= arrived_s2;
    end
  end

  // Keys below the crossing bin are fewer than K_MAX. They are kept in the record buffer, which
  // is idle outside the pass, so the fine counters of a lower bin can be rebuilt when the
  // crossing moves down to it. The coarse counters give how many keys stay and how many the
  // store holds afterwards, and the new keys are appended by the compaction of the second walk.
  always_comb begin
    store_move_t [K_MAX-1:0] kept;
    logic [K_MAX-1:0] live;
    store_prefix_t live_skip;

    for (int slot = 0; slot < K_MAX; slot++) begin
      live[slot] = (OSD_COUNT_W'(slot) < select_threshold_store_i.count)
                   && (bin_t'(select_threshold_store_i.slot[slot][OSD_KEY_W-1:FINE_W]) < crossing_s3_q);
    end
    live_skip = store_prefix(~live);
    for (int slot = 0; slot < K_MAX; slot++) begin
      kept[slot].valid = live[slot];
      kept[slot].skip  = STORE_SKIP_W'(live_skip[slot]);
      kept[slot].key   = select_threshold_store_i.slot[slot];
    end
    for (int stage = 0; stage < STORE_SKIP_W; stage++) begin
      store_move_t [K_MAX-1:0] next;
      for (int slot = 0; slot < K_MAX; slot++) begin
        next[slot] = kept[slot];
        next[slot].valid = kept[slot].valid && !kept[slot].skip[stage];
        if (slot + (1 << stage) < K_MAX) begin
          if (kept[slot+(1<<stage)].valid && kept[slot+(1<<stage)].skip[stage]) begin
            next[slot] = kept[slot+(1<<stage)];
          end
        end
      end
      kept = next;
    end
    for (int slot = 0; slot < K_MAX; slot++) begin
      threshold_select_update_s3_o.kept_key[slot] = kept[slot].key;
    end
    threshold_select_update_s3_o.valid = tap_s3_valid_q;
    threshold_select_update_s3_o.kept  = kept_s3_q;
    threshold_select_update_s3_o.total = total_s3_q;
  end

  // Fine counters of a bin. The count of the store is shared by the taps and the threshold
  // search, which never meets a tap and registers it one cycle after the start.
  assign store_bin = tap_s3_valid_q ? crossing_s3_q : search_bin_q;

  always_comb begin
    for (int fine = 0; fine < FINES; fine++) begin
      logic [K_MAX-1:0] stored;
      store_prefix_t stored_prefix;
      count_t previous;
      logic [COUNT_W:0] arrived;
      for (int slot = 0; slot < K_MAX; slot++) begin
        stored[slot] = (OSD_COUNT_W'(slot) < select_threshold_store_i.count)
                       && (bin_t'(select_threshold_store_i.slot[slot][OSD_KEY_W-1:FINE_W]) == store_bin)
                       && (select_threshold_store_i.slot[slot][FINE_W-1:0] <= FINE_W'(fine));
      end
      stored_prefix = store_prefix(stored);
      store_fine[fine] = count_t'(stored_prefix[K_MAX-1]);
      previous = (crossing_s3_q == fine_bin_q) ? fine_q[fine] : store_fine[fine];
      arrived = (COUNT_W + 1)'(arrived_s3_q[fine]);
      fine_next[fine] = saturated((COUNT_W + 1)'(previous) + arrived);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_bin_q <= bin_t'(BINS);
    end else if (core_osd_tap_clear_i) begin
      fine_bin_q <= bin_t'(BINS);
    end else if (tap_s3_valid_q) begin
      fine_bin_q <= crossing_s3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_q <= '0;
    end else if (tap_s3_valid_q) begin
      fine_q <= fine_next;
    end
  end

  // start cycle: the bin of the K-th key and the keys below it
  always_comb begin
    start_bin  = bin_t'(BINS);
    start_base = '0;
    for (int bin = BINS - 1; bin >= 0; bin--) begin
      if (coarse_q[bin] >= count_t'(select_threshold_k_i)) begin
        start_bin  = bin_t'(bin);
        start_base = (bin > 0) ? coarse_q[bin-1] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_bin_q <= '0;
      search_base_q <= '0;
      search_k_q <= '0;
      search_count_q <= 1'b0;
    end else begin
      search_count_q <= select_threshold_start_i;
      if (select_threshold_start_i) begin
        search_bin_q  <= start_bin;
        search_base_q <= start_base;
        search_k_q    <= select_threshold_k_i;
      end
    end
  end

  // next cycle: the counts of that bin at or below each fine value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_fine_q <= '0;
    end else if (search_count_q) begin
      search_fine_q <= (search_bin_q == fine_bin_q) ? fine_q : store_fine;
    end
  end

  // third cycle: the fine value of the K-th key within its bin
  always_comb begin
    count_t [FINES-1:0] in_bin;
    logic [FINES-1:0] short;
    count_t below;
    logic [FINE_W:0] fine_key;

    in_bin = search_fine_q;
    for (int fine = 0; fine < FINES; fine++) begin
      short[fine] = ((COUNT_W + 1)'(search_base_q) + (COUNT_W + 1)'(in_bin[fine]))
                    < (COUNT_W + 1)'(search_k_q);
    end
    fine_key = '0;
    below = search_base_q;
    for (int fine = 0; fine < FINES; fine++) begin
      if (short[fine]) begin
        fine_key = (FINE_W + 1)'(fine + 1);
        below = search_base_q + in_bin[fine];
      end
    end

    if (search_bin_q == bin_t'(BINS)) begin
      threshold_select_threshold_o.key = (OSD_KEY_W + 1)'(1 << OSD_KEY_W);
    end else begin
      threshold_select_threshold_o.key = (OSD_KEY_W + 1)'(search_bin_q) * (OSD_KEY_W + 1)'(FINES)
                                         + (OSD_KEY_W + 1)'(fine_key);
    end
    threshold_select_threshold_o.ties = search_k_q - below;
  end

endmodule
