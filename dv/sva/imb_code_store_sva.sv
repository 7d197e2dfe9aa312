module imb_code_store_sva
  import imb_pkg::*;
#(
    parameter int unsigned JOB_COUNT_W = $clog2(WINDOWS + 1) + 1
) (
    // the checker takes whole structs and looks at a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input cfg_req_t                                            regfile_store_cfg_req_i,
    input cfg_rsp_t                                            store_regfile_cfg_rsp_o,
    input logic                                                regfile_store_commit_i,
    input store_status_t                                       store_regfile_status_o,
    input bank_cfg_array_t                                     store_cfg_o,
    input logic                                                store_active_bank_o,
    input logic                                                store_configured_o,
    input logic            [       BANKS-1:0][   CYCLES_W-1:0] store_job_cycles_o,
    input bank_event_t                                         ingest_store_bind_i,
    input bank_event_t                                         decision_store_release_i,
    input table_req_t                                          core_store_llr_req_i,
    input table_req_t                                          conf_store_support_req_i,
    input logic            [       BANKS-1:0][JOB_COUNT_W-1:0] job_count_q,
    input logic                                                commit_start,
    input logic                                                check_done,
    input logic            [      CERR_W-1:0]                  check_error,
    input bank_cfg_t                                           shadow_cfg,
    input logic                                                flop_copy,
    input logic                                                flop_write_q,
    input logic                                                llr_copy_busy,
    input logic                                                support_copy_busy,
    input logic                                                llr_ram_req,
    input logic                                                llr_ram_we,
    input logic            [TABLE_ADDR_W-1:0]                  llr_ram_addr,
    input logic                                                support_ram_req,
    input logic                                                support_ram_we,
    input logic            [TABLE_ADDR_W-1:0]                  support_ram_addr,
    input bank_perm_array_t                                    store_perm_o,
    input bank_view_array_t                                    store_view_o,
    input bank_perm_t                                          banks_fields_shadow_perm,
    input logic                                                access_tables_dem_written
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                         busy;
  logic                         llr_write_bank;
  logic                         support_write_bank;
  logic            [ BANKS-1:0] bound;
  logic            [ BANKS-1:0] in_flight;
  logic                         switch_allowed_q;
  logic                         active_bank_q;
  logic                         out_of_reset_q;
  logic                         cfg_read_done;
  logic                         cfg_write_done;
  sliding_cfg_t                 sliding_written;
  osd_cfg_t                     osd_written;
  erasure_cfg_t                 erasure_written;
  logic                         source_access;
  logic            [       4:0] source_col;
  bank_cfg_array_t              previous_cfg_q;
  bank_cfg_t                    active_cfg;
  logic            [CERR_W-1:0] rules_failed;

  typedef logic [BENES_N-1:0][LANE_W:0] net_lanes_t;

  // inverse permutation network, switch by switch from the last stage to the first
  function automatic net_lanes_t inverse_network(logic [PERM_SETTING_W-1:0] setting, net_lanes_t lanes);
    net_lanes_t value;
    logic [LANE_W:0] held;
    int stage;
    int distance;
    int low;
    value = lanes;
    for (int step = 0; step < BENES_STAGES; step++) begin
      stage = BENES_STAGES - 1 - step;
      distance = (stage < BENES_LOG - 1) ? stage : 2 * BENES_LOG - 2 - stage;
      for (int switch_index = 0; switch_index < BENES_N / 2; switch_index++) begin
        low = ((switch_index >> distance) << (distance + 1)) | (switch_index & ((1 << distance) - 1));
        if (setting[stage*BENES_N/2+switch_index]) begin
          held = value[low];
          value[low] = value[low+(1<<distance)];
          value[low+(1<<distance)] = held;
        end
      end
    end
    return value;
  endfunction

  // DEM edges of the enabled permutation slots of block-rows below MB, in slot order
  typedef struct packed {
    logic [CERR_W-1:0] failed;
    bank_view_t view;
  } dem_result_t;

  function automatic dem_result_t dem_rules(bank_cfg_t cfg, bank_perm_t perm);
    dem_result_t result;
    net_lanes_t lanes;
    net_lanes_t columns;
    net_lanes_t first;
    int count[Z_MAX];
    int commit_rows;
    logic connect_failed;
    logic weight_failed;
    logic sliding_failed;
    result = '0;
    connect_failed = int'(cfg.dem.nx) > int'(Z_MAX);
    weight_failed = 1'b0;
    sliding_failed = 1'b0;
    first = '0;
    commit_rows = int'(cfg.sliding.commit_rounds) * int'(cfg.geometry.beats_per_round);
    for (int column = 0; column < Z_MAX; column++) begin
      count[column] = 0;
    end
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < PERM_SLOTS; slot++) begin
        lanes = '0;
        if (cfg.dem.perm_enable[row][slot] && (row < int'(cfg.geometry.mb))) begin
          for (int lane = 0; lane < Z_MAX; lane++) begin
            lanes[lane] = {LANE_W'(lane), perm[row][slot].mask[lane] && (lane < int'(cfg.geometry.z))};
            if (perm[row][slot].mask[lane] && (lane >= int'(cfg.geometry.z))) begin
              connect_failed = 1'b1;
            end
          end
        end
        columns = inverse_network(perm[row][slot].setting, lanes);
        for (int column = 0; column < Z_MAX; column++) begin
          if (columns[column][0]) begin
            if (column >= int'(cfg.dem.nx)) begin
              connect_failed = 1'b1;
            end else if ((row < commit_rows) && !cfg.dem.commit_mask[column]) begin
              sliding_failed = 1'b1;
            end
            if ((slot == 1) && first[column][0] && (first[column][LANE_W:1] == columns[column][LANE_W:1])) begin
              weight_failed = 1'b1;
            end
            if (count[column] < COL_WEIGHT_MAX) begin
              result.view[column][count[column]].valid = 1'b1;
              result.view[column][count[column]].row = ROW_W'(row);
              result.view[column][count[column]].lane = columns[column][LANE_W:1];
            end
            count[column]++;
          end
        end
        first = columns;
      end
    end
    for (int column = 0; column < Z_MAX; column++) begin
      if (count[column] > COL_WEIGHT_MAX) begin
        weight_failed = 1'b1;
      end
    end
    if (cfg.dem.nx == '0) begin
      result = '0;
    end else begin
      result.failed[CERR_DEM_CONNECT] = connect_failed;
      result.failed[CERR_DEM_WEIGHT] = weight_failed;
      result.failed[CERR_DEM_SLIDING] = sliding_failed && cfg.sliding.enable;
    end
    return result;
  endfunction

  // commit rules from the rule table, evaluated on the whole shadow bank at once
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CERR_W-1:0] commit_rules(bank_cfg_t cfg);
    logic [CERR_W-1:0] failed;
    int weight[1 << COL_W];
    int commit_rows;
    logic mask_missing;
    int flag_words;
    logic word_missing;
    failed = '0;
    mask_missing = 1'b0;
    flag_words = int'(cfg.geometry.rounds) * int'(cfg.erasure.flag_beats);
    word_missing = 1'b0;
    commit_rows = int'(cfg.sliding.commit_rounds) * int'(cfg.geometry.beats_per_round);
    for (int col = 0; col < (1 << COL_W); col++) begin
      weight[col] = 0;
    end
    failed[CERR_GEOMETRY] = (cfg.geometry.mb == '0) || (int'(cfg.geometry.mb) > int'(MB_MAX))
                            || (cfg.geometry.nb == '0) || (int'(cfg.geometry.nb) > int'(NB_MAX))
                            || (int'(cfg.geometry.z) < 2) || (int'(cfg.geometry.z) > int'(Z_MAX));
    failed[CERR_FRAMING] = (cfg.geometry.rounds == '0) || (cfg.geometry.beats_per_round == '0)
                           || (int'(cfg.geometry.rounds) * int'(cfg.geometry.beats_per_round)
                               != int'(cfg.geometry.mb));
    // an enabled permutation position is never a circulant slot
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < PERM_SLOTS; slot++) begin
        if (cfg.dem.perm_enable[row][slot]) begin
          cfg.rows[row][PERM_FIRST_SLOT+slot].valid = 1'b0;
        end
      end
    end
    for (int row = 0; row < MB_MAX; row++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (cfg.rows[row][slot].valid && (row < int'(cfg.geometry.mb))) begin
          weight[cfg.rows[row][slot].col]++;
          if (int'(cfg.rows[row][slot].col) >= int'(cfg.geometry.nb)) begin
            failed[CERR_SLOT_COL] = 1'b1;
          end
          if (int'(cfg.rows[row][slot].shift) >= int'(cfg.geometry.z)) begin
            failed[CERR_SHIFT] = 1'b1;
          end
          for (int other = 0; other < SLOTS; other++) begin
            if ((other != slot) && cfg.rows[row][other].valid
                && (cfg.rows[row][other].col == cfg.rows[row][slot].col)) begin
              failed[CERR_SLOT_DUP] = 1'b1;
            end
          end
        end
        if (cfg.rows[row][slot].valid && (row < commit_rows)
            && (int'(cfg.rows[row][slot].col) < int'(cfg.geometry.nb))
            && ((int'(cfg.rows[row][slot].col) >= int'(NB_MAX))
                || !cfg.sliding.commit_mask[cfg.rows[row][slot].col])) begin
          mask_missing = 1'b1;
        end
      end
    end
    for (int col = 0; col < (1 << COL_W); col++) begin
      if (weight[col] > int'(COL_WEIGHT_MAX)) begin
        failed[CERR_COL_WEIGHT] = 1'b1;
      end
    end
    failed[CERR_ITER_CAP] = (cfg.iter_cap == '0) || (int'(cfg.iter_cap) > int'(ITER_CAP_MAX));
    failed[CERR_DECODE] = (cfg.norm == '0) || (int'(cfg.norm) > 16)
                          || (int'(cfg.logicals) > int'(LOGICALS));
    failed[CERR_SLIDING] = cfg.sliding.enable
                           && ((int'(cfg.geometry.rounds) < 2) || (cfg.sliding.commit_rounds == '0)
                               || (cfg.sliding.commit_rounds >= cfg.geometry.rounds)
                               || mask_missing);
    failed[CERR_OSD] = cfg.osd.enable
                       && ((cfg.osd.k == '0) || (int'(cfg.osd.k) > int'(K_MAX))
                           || (int'(cfg.osd.order) > int'(OSD_ORDER_MAX)));
    for (int col = 0; col < NB_MAX; col++) begin
      if ((col < int'(cfg.geometry.nb)) && cfg.erasure.source[col].enable
          && (int'(cfg.erasure.source[col].word) >= flag_words)) begin
        word_missing = 1'b1;
      end
    end
    if ((cfg.dem.nx != '0) && cfg.dem.source.enable && (int'(cfg.dem.source.word) >= flag_words)) begin
      word_missing = 1'b1;
    end
    failed[CERR_ERASURE] = (cfg.erasure.flag_beats != '0)
                           && ((flag_words > int'(FW_MAX)) || word_missing);
    return failed;
  endfunction

  // an enabled source of a block-column below NB names a word at or above ROUNDS x FB
  function automatic logic source_out_of_range(bank_cfg_t cfg);
    logic found;
    found = 1'b0;
    for (int col = 0; col < NB_MAX; col++) begin
      if ((col < int'(cfg.geometry.nb)) && cfg.erasure.source[col].enable
          && (int'(cfg.erasure.source[col].word)
              >= int'(cfg.geometry.rounds) * int'(cfg.erasure.flag_beats))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // J(b), plus O(b) with OSD enabled, saturating at the width of the bound
  function automatic int unsigned expected_job_cycles(bank_cfg_t cfg);
    int unsigned issue;
    int unsigned bound;
    int unsigned walk;
    walk = int'(cfg.geometry.nb) + ((cfg.dem.nx != '0) ? 1 : 0);
    issue = (int'(cfg.geometry.mb) > int'(PIPE_DEPTH)) ? int'(cfg.geometry.mb) : PIPE_DEPTH;
    bound = JOB_FIXED_CYCLES + 2 * walk + (int'(cfg.iter_cap) + 1) * issue + 3 * PIPE_DEPTH;
    if (cfg.osd.enable) begin
      bound += OSD_FIXED_CYCLES + walk + int'(cfg.osd.k)
               + 2 * ((int'(cfg.osd.k) + OSD_GROUP - 1) / OSD_GROUP);
    end
    return (bound >= (1 << CYCLES_W)) ? (1 << CYCLES_W) - 1 : bound;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = store_regfile_status_o.busy;

  // A reset that spans one rising edge is already released when the checks of that edge run,
  // so disable iff does not cover them. Checks that reach back across an edge are guarded by
  // this flop, which reads 0 at the first edge after every reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign llr_write_bank = llr_ram_addr[TABLE_ADDR_W-1];
  assign support_write_bank = support_ram_addr[TABLE_ADDR_W-1];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bound[bank] = ingest_store_bind_i.valid && (ingest_store_bind_i.bank == BANK_W'(bank));
    assign in_flight[bank] = (job_count_q[bank] != '0) || bound[bank];

    // banks in use are frozen
    a_cfg_frozen_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight[bank] ##1 out_of_reset_q |-> $stable(
        store_cfg_o[bank]
    ));

    a_cfg_frozen_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (store_active_bank_o == BANK_W'(bank)) ##1 out_of_reset_q |-> $stable(
        store_cfg_o[bank]
    ));

    a_job_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_count_q[bank] <= JOB_COUNT_W'(WINDOWS));
  end

  // table rows of a bank in use
  a_llr_write_idle_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (llr_ram_req && llr_ram_we) |-> !in_flight[llr_write_bank]
                                    && (llr_write_bank != store_active_bank_o));

  a_support_write_idle_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (support_ram_req && support_ram_we) |-> !in_flight[support_write_bank]
                                            && (support_write_bank != store_active_bank_o));

  a_llr_write_busy_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (llr_ram_req && llr_ram_we && busy) |-> llr_copy_busy);

  a_support_write_busy_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (support_ram_req && support_ram_we && busy) |-> support_copy_busy);

  // busy covers drain and copy
  a_idle_shadow_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy |-> (job_count_q[!store_active_bank_o] == '0));

  a_idle_no_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !busy |-> !llr_copy_busy && !support_copy_busy);

  a_busy_ends_with_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_of_reset_q && $fell(
      busy
  ) |-> store_regfile_status_o.commit_done || store_regfile_status_o.commit_error);

  a_pulses_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (store_regfile_status_o.commit_done || store_regfile_status_o.commit_error) |-> !busy);

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_regfile_status_o.commit_done |=> !store_regfile_status_o.commit_done);

  a_error_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_regfile_status_o.commit_error |=> !store_regfile_status_o.commit_error);

  a_busy_cfg_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (busy && !flop_copy) ##1 out_of_reset_q |-> $stable(
      store_cfg_o
  ));

  // A flop-field write lands a cycle after its request, and it must still find
  // the store idle, or it would change a bank under the commit check or the copy.
  a_write_lands_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flop_write_q |-> !busy);

  // second commit while busy
  a_commit_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (busy && regfile_store_commit_i) |-> !commit_start);

  a_commit_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_start ##1 out_of_reset_q |-> busy);

  // commit check
  dem_result_t dem_expected;
  logic        dem_on;

  assign dem_expected = dem_rules(shadow_cfg, banks_fields_shadow_perm);
  assign rules_failed = commit_rules(shadow_cfg) | dem_expected.failed;
  assign dem_on = (shadow_cfg.dem.nx != '0);

  a_check_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_start && !dem_on ##1 out_of_reset_q [*(MB_MAX + 3)] |-> check_done);

  a_check_time_dem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_start && dem_on ##1 (out_of_reset_q && !check_done) [*(2 * MB_MAX + 3)] ##1 out_of_reset_q
    |-> check_done);

  // the column view of the checked bank is in place when the check ends
  a_check_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error == '0) |-> (store_view_o[!store_active_bank_o] == dem_expected.view));

  c_dem_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_done && (check_error == '0) && dem_on);

  c_dem_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error[CERR_DEM_SLIDING:CERR_DEM_CONNECT] != '0));

  a_check_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_done |-> (check_error == rules_failed));

  c_sliding_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_done && check_error[CERR_SLIDING]);

  c_sliding_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error == '0) && shadow_cfg.sliding.enable);

  c_osd_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_done && check_error[CERR_OSD]);

  c_osd_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error == '0) && shadow_cfg.osd.enable);

  c_erasure_refused_alone :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error == CERR_W'(1) << CERR_ERASURE));

  c_erasure_off_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error == '0) && (shadow_cfg.erasure.flag_beats == '0)
    && source_out_of_range(
      shadow_cfg
  ));

  c_erasure_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    check_done && (check_error == '0) && (shadow_cfg.erasure.flag_beats != '0));

  // sliding-window fields of the shadow bank: read, written with strobes, copied, reset
  assign cfg_read_done = regfile_store_cfg_req_i.valid && !regfile_store_cfg_req_i.write
                         && store_regfile_cfg_rsp_o.done && !store_regfile_cfg_rsp_o.error;
  assign cfg_write_done = regfile_store_cfg_req_i.valid && regfile_store_cfg_req_i.write
                          && store_regfile_cfg_rsp_o.done && !store_regfile_cfg_rsp_o.error;

  always_comb begin
    sliding_written = shadow_cfg.sliding;
    if (regfile_store_cfg_req_i.strb[0]) begin
      sliding_written.enable = regfile_store_cfg_req_i.wdata[0];
      sliding_written.commit_rounds = MB_W'(regfile_store_cfg_req_i.wdata[7:4]);
    end
    for (int col = 0; col < NB_MAX; col++) begin
      if (regfile_store_cfg_req_i.strb[col/8]) begin
        sliding_written.commit_mask[col] = regfile_store_cfg_req_i.wdata[col];
      end
    end
  end

  a_sliding_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && (regfile_store_cfg_req_i.addr == REG_CFG_SLIDING)
    |-> (store_regfile_cfg_rsp_o.rdata
         == {24'b0, 4'(shadow_cfg.sliding.commit_rounds), 3'b0, shadow_cfg.sliding.enable}));

  a_commit_mask_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && (regfile_store_cfg_req_i.addr == REG_CFG_COMMIT_MASK)
    |-> (store_regfile_cfg_rsp_o.rdata == APB_DATA_W'(shadow_cfg.sliding.commit_mask)));

  a_sliding_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_SLIDING) ##1 out_of_reset_q [*2]
    |-> (shadow_cfg.sliding.enable == $past(
      sliding_written.enable, 2
  )) && (shadow_cfg.sliding.commit_rounds == $past(
      sliding_written.commit_rounds, 2
  )) && $stable(
      shadow_cfg.sliding.commit_mask
  ));

  a_commit_mask_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_COMMIT_MASK)
    ##1 out_of_reset_q [*2]
    |-> (shadow_cfg.sliding.commit_mask == $past(
      sliding_written.commit_mask, 2
  )) && $stable(
      shadow_cfg.sliding.enable
  ) && $stable(
      shadow_cfg.sliding.commit_rounds
  ));

  // Both OSD registers are merged into one struct here, and each write check reads only the
  // fields of its own register.
  always_comb begin
    osd_written = shadow_cfg.osd;
    if (regfile_store_cfg_req_i.strb[0]) begin
      osd_written.enable = regfile_store_cfg_req_i.wdata[0];
      osd_written.accept = regfile_store_cfg_req_i.wdata[1];
      osd_written.threshold = CONF_W'(regfile_store_cfg_req_i.wdata[6:0]);
    end
    if (regfile_store_cfg_req_i.strb[1]) begin
      osd_written.k = OSD_K_W'(regfile_store_cfg_req_i.wdata[13:8]);
    end
    if (regfile_store_cfg_req_i.strb[2]) begin
      osd_written.order = OSD_ORDER_W'(regfile_store_cfg_req_i.wdata[18:16]);
      osd_written.cost_limit[7:0] = regfile_store_cfg_req_i.wdata[23:16];
    end
    if (regfile_store_cfg_req_i.strb[3]) begin
      osd_written.cost_limit[12:8] = regfile_store_cfg_req_i.wdata[28:24];
    end
  end

  a_osd_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && (regfile_store_cfg_req_i.addr == REG_CFG_OSD)
    |-> (store_regfile_cfg_rsp_o.rdata
         == {13'b0, 3'(shadow_cfg.osd.order), 2'b0, 6'(shadow_cfg.osd.k), 6'b0,
             shadow_cfg.osd.accept, shadow_cfg.osd.enable}));

  a_osd_limits_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && (regfile_store_cfg_req_i.addr == REG_CFG_OSD_LIMITS)
    |-> (store_regfile_cfg_rsp_o.rdata
         == {3'b0, 13'(shadow_cfg.osd.cost_limit), 9'b0, 7'(shadow_cfg.osd.threshold)}));

  a_osd_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_OSD) ##1 out_of_reset_q [*2]
    |-> (shadow_cfg.osd.enable == $past(
      osd_written.enable, 2
  )) && (shadow_cfg.osd.accept == $past(
      osd_written.accept, 2
  )) && (shadow_cfg.osd.k == $past(
      osd_written.k, 2
  )) && (shadow_cfg.osd.order == $past(
      osd_written.order, 2
  )) && $stable(
      shadow_cfg.osd.threshold
  ) && $stable(
      shadow_cfg.osd.cost_limit
  ));

  a_osd_limits_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_OSD_LIMITS) ##1 out_of_reset_q [*2]
    |-> (shadow_cfg.osd.threshold == $past(
      osd_written.threshold, 2
  )) && (shadow_cfg.osd.cost_limit == $past(
      osd_written.cost_limit, 2
  )) && $stable(
      shadow_cfg.osd.enable
  ) && $stable(
      shadow_cfg.osd.accept
  ) && $stable(
      shadow_cfg.osd.k
  ) && $stable(
      shadow_cfg.osd.order
  ));

  a_osd_reset :
  assert property (@(posedge clk_i) !rst_ni |-> (store_cfg_o[0].osd == store_cfg_o[1].osd)
      && !store_cfg_o[0].osd.enable && !store_cfg_o[0].osd.accept
      && (store_cfg_o[0].osd.k == OSD_K_RESET) && (store_cfg_o[0].osd.order == OSD_ORDER_RESET)
      && (store_cfg_o[0].osd.threshold == '0)
      && (store_cfg_o[0].osd.cost_limit == OSD_COST_LIMIT_RESET));

  c_osd_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_OSD)
    && (regfile_store_cfg_req_i.strb == '1));

  // erasure fields of the shadow bank: read, written with strobes, reset
  assign source_col = regfile_store_cfg_req_i.addr[6:2];
  assign source_access = (regfile_store_cfg_req_i.addr[APB_ADDR_W-1:7]
                          == REG_CFG_ERASURE_SOURCE_BASE[APB_ADDR_W-1:7])
                         && (regfile_store_cfg_req_i.addr[1:0] == 2'b00);

  always_comb begin
    erasure_written = shadow_cfg.erasure;
    if (regfile_store_cfg_req_i.addr == REG_CFG_ERASURE) begin
      if (regfile_store_cfg_req_i.strb[0]) begin
        erasure_written.flag_beats = FB_W'(regfile_store_cfg_req_i.wdata[4:0]);
        erasure_written.bin_shift = regfile_store_cfg_req_i.wdata[7:5];
      end
      if (regfile_store_cfg_req_i.strb[1]) begin
        erasure_written.prior = QMAG_W'(regfile_store_cfg_req_i.wdata[14:8]);
      end
      if (regfile_store_cfg_req_i.strb[2]) begin
        erasure_written.limit[7:0] = regfile_store_cfg_req_i.wdata[23:16];
      end
      if (regfile_store_cfg_req_i.strb[3]) begin
        erasure_written.limit[15:8] = regfile_store_cfg_req_i.wdata[31:24];
      end
    end
    for (int col = 0; col < NB_MAX; col++) begin
      if (source_access && (int'(source_col) == col)) begin
        if (regfile_store_cfg_req_i.strb[0]) begin
          erasure_written.source[col].enable = regfile_store_cfg_req_i.wdata[0];
        end
        if (regfile_store_cfg_req_i.strb[1]) begin
          erasure_written.source[col].word = FLAG_W'(regfile_store_cfg_req_i.wdata[12:8]);
        end
      end
    end
  end

  a_erasure_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && (regfile_store_cfg_req_i.addr == REG_CFG_ERASURE)
    |-> (store_regfile_cfg_rsp_o.rdata
         == {16'(shadow_cfg.erasure.limit), 1'b0, 7'(shadow_cfg.erasure.prior), shadow_cfg.erasure.bin_shift,
             5'(shadow_cfg.erasure.flag_beats)}));

  a_erasure_source_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && source_access
    |-> (store_regfile_cfg_rsp_o.rdata
         == ((int'(source_col) < int'(NB_MAX))
             ? {19'b0, 5'(shadow_cfg.erasure.source[source_col].word), 7'b0,
                shadow_cfg.erasure.source[source_col].enable}
             : APB_DATA_W'(0))));

  // sources 24 to 31 lie outside the map
  a_erasure_source_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_cfg_req_i.valid && store_regfile_cfg_rsp_o.done && source_access
    |-> (store_regfile_cfg_rsp_o.error
         == ((int'(source_col) >= 24) || (regfile_store_cfg_req_i.write && busy))));

  a_erasure_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && ((regfile_store_cfg_req_i.addr == REG_CFG_ERASURE) || source_access)
    ##1 out_of_reset_q [*2]
    |-> (shadow_cfg.erasure == $past(
      erasure_written, 2
  )));

  a_erasure_reset :
  assert property (@(posedge clk_i) !rst_ni |-> (store_cfg_o[0].erasure == store_cfg_o[1].erasure)
      && (store_cfg_o[0].erasure.flag_beats == '0) && (store_cfg_o[0].erasure.prior == '0)
      && (store_cfg_o[0].erasure.bin_shift == '0)
      && (store_cfg_o[0].erasure.limit == ERASURE_LIMIT_RESET)
      && (store_cfg_o[0].erasure.source == '0));

  c_erasure_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_ERASURE)
    && (regfile_store_cfg_req_i.strb == '1));

  c_erasure_source_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && source_access && (int'(source_col) == int'(NB_MAX) - 1)
    && (regfile_store_cfg_req_i.strb[1:0] == 2'b11));

  c_erasure_source_ignored :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && source_access && (int'(source_col) >= int'(NB_MAX)));

  // DEM fields and permutation slots of the shadow bank read back as stored, bits past the build's
  // widths as 0
  function automatic logic [APB_DATA_W-1:0] dem_image(bank_cfg_t cfg, bank_perm_t perm,
                                                      logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] image;
    logic [2*APB_DATA_W-1:0] lanes;
    logic [11*APB_DATA_W-1:0] setting;
    int row;
    int slot;
    int word;
    image = '0;
    row = int'(addr[9:7]);
    slot = int'(addr[6]);
    word = int'(addr[5:2]);
    if (addr == REG_CFG_DEM) begin
      image = APB_DATA_W'(cfg.dem.nx);
    end else if (addr == REG_CFG_DEM_SOURCE) begin
      image = APB_DATA_W'(cfg.dem.source.enable) | (APB_DATA_W'(cfg.dem.source.word) << 8);
    end else if ((addr == REG_CFG_DEM_COMMIT_MASK) || (addr == REG_CFG_DEM_COMMIT_MASK + 4)) begin
      lanes = (2 * APB_DATA_W)'(cfg.dem.commit_mask);
      image = (addr == REG_CFG_DEM_COMMIT_MASK) ? lanes[APB_DATA_W-1:0] : lanes[2*APB_DATA_W-1:APB_DATA_W];
    end else if (row < MB_MAX) begin
      lanes = (2 * APB_DATA_W)'(perm[row][slot].mask);
      setting = (11 * APB_DATA_W)'(perm[row][slot].setting);
      if (word == 0) begin
        image = APB_DATA_W'(cfg.dem.perm_enable[row][slot]);
      end else if (word < 3) begin
        image = lanes[APB_DATA_W*(word-1)+:APB_DATA_W];
      end else if (word < 14) begin
        image = setting[APB_DATA_W*(word-3)+:APB_DATA_W];
      end
    end
    return image;
  endfunction

  logic dem_access;
  logic perm_access;

  assign perm_access = (regfile_store_cfg_req_i.addr[APB_ADDR_W-1:10] == REG_CFG_PERM_BASE[APB_ADDR_W-1:10])
                       && (regfile_store_cfg_req_i.addr[1:0] == 2'b00);
  assign dem_access = perm_access || (regfile_store_cfg_req_i.addr == REG_CFG_DEM)
                      || (regfile_store_cfg_req_i.addr == REG_CFG_DEM_SOURCE)
                      || (regfile_store_cfg_req_i.addr == REG_CFG_DEM_COMMIT_MASK)
                      || (regfile_store_cfg_req_i.addr == REG_CFG_DEM_COMMIT_MASK + 4);

  a_dem_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_read_done && dem_access
    |-> (store_regfile_cfg_rsp_o.rdata == dem_image(shadow_cfg, banks_fields_shadow_perm,
                                                    regfile_store_cfg_req_i.addr)));

  // rows at and above MB_MAX are unmapped, every other DEM field answers without a wait state
  a_dem_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_cfg_req_i.valid && dem_access
    |-> store_regfile_cfg_rsp_o.done
        && (store_regfile_cfg_rsp_o.error
            == ((perm_access && (int'(regfile_store_cfg_req_i.addr[9:7]) >= int'(MB_MAX)))
                || (regfile_store_cfg_req_i.write && busy))));

  // a full-word write reads back as the written value within the build's widths
  a_dem_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && dem_access && (regfile_store_cfg_req_i.strb == '1) ##1 out_of_reset_q [*2]
    |-> (dem_image(shadow_cfg, banks_fields_shadow_perm, $past(regfile_store_cfg_req_i.addr, 2))
         == ($past(regfile_store_cfg_req_i.wdata, 2)
             & dem_image('1, '1, $past(regfile_store_cfg_req_i.addr, 2)))));

  c_perm_setting_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && perm_access && (regfile_store_cfg_req_i.addr[5:2] == 4'd13));

  // job bound of a bank whose fields have settled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_cfg_q <= '0;
    end else begin
      previous_cfg_q <= store_cfg_o;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_job_bound
    a_job_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset_q && (store_cfg_o[bank] == previous_cfg_q[bank])
      |-> (int'(store_job_cycles_o[bank]) == expected_job_cycles(
        store_cfg_o[bank]
    )));

    c_job_bound_osd :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      store_cfg_o[bank].osd.enable && (store_active_bank_o == BANK_W'(bank)));
  end

  assign active_cfg = store_cfg_o[store_active_bank_o];

  a_copy_whole_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flop_copy ##1 out_of_reset_q |-> (shadow_cfg == $past(
      active_cfg
  )));

  // permutation slots and column view of the active bank, a cycle late
  bank_perm_t active_perm;
  bank_view_t active_view;
  bank_perm_t active_perm_q;
  bank_view_t active_view_q;

  assign active_perm = store_perm_o[store_active_bank_o];
  assign active_view = store_view_o[store_active_bank_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_perm_q <= '0;
      active_view_q <= '0;
    end else begin
      active_perm_q <= active_perm;
      active_view_q <= active_view;
    end
  end

  a_copy_perm_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flop_copy ##1 out_of_reset_q
    |-> (store_perm_o[!store_active_bank_o] == active_perm_q)
        && (store_view_o[!store_active_bank_o] == active_view_q));

  // they never change while the bank is active
  a_perm_view_frozen_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 out_of_reset_q && $stable(store_active_bank_o)
    |-> (active_perm == active_perm_q) && (active_view == active_view_q));

  a_perm_reset :
  assert property (@(posedge clk_i) !rst_ni |-> (store_perm_o == '0) && (store_view_o == '0)
      && (store_cfg_o[0].dem == '0) && (store_cfg_o[1].dem == '0));

  // the copy takes the DEM rows only once a DEM word has been written
  a_dem_row_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy && llr_ram_req && llr_ram_we && (llr_ram_addr[TABLE_ROW_W-1:0] == TABLE_ROW_W'(DEM_COL))
    |-> access_tables_dem_written);

  c_dem_row_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    busy && support_ram_req && support_ram_we
    && (support_ram_addr[TABLE_ROW_W-1:0] == TABLE_ROW_W'(DEM_COL)));

  a_sliding_reset :
  assert property (@(posedge clk_i) !rst_ni |-> (store_cfg_o[0].sliding == '0)
                                               && (store_cfg_o[1].sliding == '0));

  c_sliding_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_write_done && (regfile_store_cfg_req_i.addr == REG_CFG_SLIDING)
    && (regfile_store_cfg_req_i.strb[0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
    end else begin
      active_bank_q <= store_active_bank_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_allowed_q <= 1'b0;
    end else if (commit_start) begin
      switch_allowed_q <= 1'b1;
    end else if (store_active_bank_o != active_bank_q) begin
      switch_allowed_q <= 1'b0;
    end
  end

  a_one_switch_per_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (store_active_bank_o != active_bank_q) |-> switch_allowed_q && busy && store_configured_o);

  a_configured_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_configured_o ##1 out_of_reset_q |-> store_configured_o);

  // datapath reads always win
  a_llr_read_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_store_llr_req_i.valid |-> llr_ram_req && !llr_ram_we
        && (llr_ram_addr == {core_store_llr_req_i.bank, TABLE_ROW_W'(core_store_llr_req_i.col)}));

  a_support_read_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conf_store_support_req_i.valid |-> support_ram_req && !support_ram_we
        && (support_ram_addr
            == {conf_store_support_req_i.bank, TABLE_ROW_W'(conf_store_support_req_i.col)}));

  // configuration access handshake
  a_rsp_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_regfile_cfg_rsp_o.done |-> regfile_store_cfg_req_i.valid);

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regfile_store_cfg_req_i.valid && !store_regfile_cfg_rsp_o.done ##1 out_of_reset_q
    |-> regfile_store_cfg_req_i.valid && $stable(
      regfile_store_cfg_req_i
  ));

  a_rsp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_regfile_cfg_rsp_o.done ##1 out_of_reset_q |-> !store_regfile_cfg_rsp_o.done);

  a_busy_write_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regfile_store_cfg_req_i.valid && regfile_store_cfg_req_i.write && busy
        && store_regfile_cfg_rsp_o.done) |-> store_regfile_cfg_rsp_o.error);

  // job accounting
  a_bind_active_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingest_store_bind_i.valid |-> (ingest_store_bind_i.bank == store_active_bank_o)
                                  && store_configured_o);

  a_release_bound_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_store_release_i.valid |-> (job_count_q[decision_store_release_i.bank] != '0));

endmodule
