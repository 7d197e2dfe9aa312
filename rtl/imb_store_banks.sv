module imb_store_banks
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // commit
    input  logic          regfile_store_commit_i,
    output store_status_t store_regfile_status_o,

    // shadow bank
    input  bank_write_t fields_banks_write_i,
    output bank_cfg_t   banks_fields_shadow_cfg_o,
    output logic        banks_access_busy_o,
    output logic        banks_access_shadow_bank_o,

    // permutation slots of the shadow bank
    input  logic       [MB_MAX-1:0][PERM_SLOTS-1:0] fields_banks_perm_write_i,
    input  bank_perm_t                              fields_banks_perm_i,
    output bank_perm_t                              banks_fields_shadow_perm_o,

    // table re-sync
    output logic banks_table_copy_start_o,
    input  logic llr_banks_copy_busy_i,
    input  logic support_banks_copy_busy_i,

    // banks
    output bank_cfg_array_t                            store_cfg_o,
    output logic                                       store_active_bank_o,
    output logic                                       store_configured_o,
    output logic             [BANKS-1:0][CYCLES_W-1:0] store_job_cycles_o,
    output bank_perm_array_t                           store_perm_o,
    output bank_view_array_t                           store_view_o,

    // jobs in flight per bank
    input bank_event_t ingest_store_bind_i,
    input bank_event_t decision_store_release_i
);

  localparam int unsigned JOB_COUNT_W = $clog2(WINDOWS + 1) + 1;
  localparam int unsigned JOB_TERM_W = ITER_W + MB_W + 1;
  localparam int unsigned OSD_GROUP_SHIFT = $clog2(OSD_GROUP);

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_CHECK,
    COMMIT_DRAIN,
    COMMIT_COPY
  } commit_state_e;

  function automatic bank_cfg_t bank_reset_value();
    bank_cfg_t cfg;
    cfg = '0;
    cfg.norm = NORM_RESET;
    cfg.iter_cap = ITER_CAP_RESET;
    cfg.deadline = DEADLINE_RESET;
    cfg.osd.k = OSD_K_RESET;
    cfg.osd.order = OSD_ORDER_RESET;
    cfg.osd.cost_limit = OSD_COST_LIMIT_RESET;
    cfg.erasure.limit = ERASURE_LIMIT_RESET;
    for (int row = 0; row < OUTCOME_W; row++) begin
      cfg.outcome_map[row] = OUTCOME_W'(1) << row;
    end
    return cfg;
  endfunction

  function automatic logic [CYCLES_W-1:0] job_cycles(logic [MB_W-1:0] mb, logic [NB_W:0] nb,
                                                     logic [ITER_W-1:0] iter_cap);
    logic [        MB_W:0] issue_cycles;
    logic [JOB_TERM_W-1:0] iterations;
    issue_cycles = (int'(mb) > int'(PIPE_DEPTH)) ? {1'b0, mb} : (MB_W + 1)'(PIPE_DEPTH);
    iterations   = (JOB_TERM_W'(iter_cap) + JOB_TERM_W'(1)) * JOB_TERM_W'(issue_cycles);
    return CYCLES_W'(JOB_FIXED_CYCLES + 3 * PIPE_DEPTH) + CYCLES_W'({nb, 1'b0})
           + CYCLES_W'(iterations);
  endfunction

  // O(b) = OSD_FIXED_CYCLES + NB + K + 2*ceil(K/8)
  function automatic logic [CYCLES_W-1:0] osd_cycles(logic [NB_W:0] nb, logic [OSD_K_W-1:0] k);
    logic [OSD_K_W:0] groups;
    groups = ({1'b0, k} + (OSD_K_W + 1)'(OSD_GROUP - 1)) >> OSD_GROUP_SHIFT;
    return CYCLES_W'(OSD_FIXED_CYCLES) + CYCLES_W'(nb) + CYCLES_W'(k) + CYCLES_W'({groups, 1'b0});
  endfunction

  localparam bank_cfg_t BANK_CFG_RESET = bank_reset_value();
  localparam logic [CYCLES_W-1:0] JOB_CYCLES_RESET = job_cycles(
      BANK_CFG_RESET.geometry.mb, {1'b0, BANK_CFG_RESET.geometry.nb}, BANK_CFG_RESET.iter_cap
  );

  // banks and commit state
  bank_cfg_array_t                                     cfg_q;
  logic             [ BANKS-1:0][        CYCLES_W-1:0] job_cycles_q;
  logic             [ BANKS-1:0][        CYCLES_W-1:0] decode_cycles;
  logic             [ BANKS-1:0][        CYCLES_W-1:0] osd_extra_cycles;
  logic             [ BANKS-1:0][              NB_W:0] walk_cols;
  logic             [ BANKS-1:0][        CYCLES_W-1:0] bound_sum;
  logic             [ BANKS-1:0]                       bound_carry;
  logic             [ BANKS-1:0][     JOB_COUNT_W-1:0] job_count_q;
  commit_state_e                                       commit_state_q;
  logic                                                active_bank_q;
  logic                                                configured_q;
  logic                                                commit_done_q;
  logic                                                commit_error_q;
  logic             [CERR_W-1:0]                       error_code_q;

  logic                                                shadow_bank;
  bank_cfg_t                                           shadow_cfg;
  logic                                                commit_busy;
  logic                                                commit_start;
  logic                                                check_done;
  logic             [CERR_W-1:0]                       check_error;
  logic                                                commit_switch;
  logic                                                drain_done;
  logic                                                flop_copy;
  logic                                                copy_done;
  logic             [ BANKS-1:0]                       bank_write_en;
  logic             [ BANKS-1:0]                       bank_written_q;
  logic             [ BANKS-1:0]                       bank_bind;
  logic             [ BANKS-1:0]                       bank_release;
  bank_cfg_t                                           bank_write_cfg;

  // permutation slots and column views
  bank_perm_array_t                                    perm_q;
  bank_view_array_t                                    view_q;
  logic             [ Z_MAX-1:0]                       view_write;
  logic             [ Z_MAX-1:0][DEM_EDGE_COUNT_W-1:0] view_index;
  dem_edge_t        [ Z_MAX-1:0]                       view_edge;

  assign shadow_bank = !active_bank_q;
  assign shadow_cfg = cfg_q[shadow_bank];
  assign commit_busy = (commit_state_q != COMMIT_IDLE);

  // bank flops
  assign bank_write_cfg = flop_copy ? cfg_q[active_bank_q] : fields_banks_write_i.cfg;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_write_en[bank] = (BANK_W'(bank) == shadow_bank)
                                 && (flop_copy || fields_banks_write_i.valid);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[bank] <= BANK_CFG_RESET;
      end else if (bank_write_en[bank]) begin
        cfg_q[bank] <= bank_write_cfg;
      end
    end

    // The job time follows its bank a cycle late, which keeps the multiplier off the write path.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_written_q[bank] <= 1'b0;
      end else begin
        bank_written_q[bank] <= bank_write_en[bank];
      end
    end

    // permutation slots
    for (genvar row = 0; row < MB_MAX; row++) begin : g_perm_row
      for (genvar slot = 0; slot < PERM_SLOTS; slot++) begin : g_perm_slot
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            perm_q[bank][row][slot] <= '0;
          end else if ((BANK_W'(bank) == shadow_bank)
                       && (flop_copy || fields_banks_perm_write_i[row][slot])) begin
            perm_q[bank][row][slot] <= flop_copy ? perm_q[active_bank_q][row][slot]
                                                 : fields_banks_perm_i[row][slot];
          end
        end
      end
    end

    // The column view of the shadow bank is cleared when its commit starts and built by the
    // check, so it is complete before the bank becomes active.
    for (genvar column = 0; column < Z_MAX; column++) begin : g_view_column
      for (genvar index = 0; index < COL_WEIGHT_MAX; index++) begin : g_view_edge
        logic view_append;
        assign view_append = view_write[column] && (view_index[column] == DEM_EDGE_COUNT_W'(index));

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            view_q[bank][column][index] <= '0;
          end else if ((BANK_W'(bank) == shadow_bank)
                       && (flop_copy || commit_start || view_append)) begin
            if (flop_copy) begin
              view_q[bank][column][index] <= view_q[active_bank_q][column][index];
            end else if (commit_start) begin
              view_q[bank][column][index] <= '0;
            end else begin
              view_q[bank][column][index] <= view_edge[column];
            end
          end
        end
      end
    end

    // job bound, with the OSD time added when the bank enables it, saturating; the DEM word
    // is one more block-column for both
    assign walk_cols[bank] = {1'b0, cfg_q[bank].geometry.nb}
                             + (NB_W + 1)'(cfg_q[bank].dem.nx != '0);
    assign decode_cycles[bank] = job_cycles(
        cfg_q[bank].geometry.mb, walk_cols[bank], cfg_q[bank].iter_cap
    );
    assign osd_extra_cycles[bank] = {CYCLES_W{cfg_q[bank].osd.enable}} & osd_cycles(
        walk_cols[bank], cfg_q[bank].osd.k
    );
    assign {bound_carry[bank], bound_sum[bank]} = {1'b0, decode_cycles[bank]}
                                                  + {1'b0, osd_extra_cycles[bank]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_cycles_q[bank] <= JOB_CYCLES_RESET;
      end else if (bank_written_q[bank]) begin
        job_cycles_q[bank] <= bound_sum[bank] | {CYCLES_W{bound_carry[bank]}};
      end
    end

    assign bank_bind[bank] = ingest_store_bind_i.valid
                             && (ingest_store_bind_i.bank == BANK_W'(bank));
    assign bank_release[bank] = decision_store_release_i.valid
                                && (decision_store_release_i.bank == BANK_W'(bank));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_count_q[bank] <= '0;
      end else if (bank_bind[bank] != bank_release[bank]) begin
        job_count_q[bank] <= bank_bind[bank] ? job_count_q[bank] + JOB_COUNT_W'(1)
                                             : job_count_q[bank] - JOB_COUNT_W'(1);
      end
    end
  end

  // commit sequence
  assign commit_start = regfile_store_commit_i && !commit_busy;
  assign commit_switch = (commit_state_q == COMMIT_CHECK) && check_done && (check_error == '0);
  assign drain_done = (commit_state_q == COMMIT_DRAIN) && (job_count_q[shadow_bank] == '0);
  assign flop_copy = drain_done;
  assign copy_done = (commit_state_q == COMMIT_COPY) && !llr_banks_copy_busy_i
                     && !support_banks_copy_busy_i;

  imb_commit_check #(
      .ERROR_W(CERR_W)
  ) u_commit_check (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .store_check_start_i     (commit_start),
      .store_check_geometry_i  (shadow_cfg.geometry),
      .store_check_rows_i      (shadow_cfg.rows),
      .store_check_norm_i      (shadow_cfg.norm),
      .store_check_iter_cap_i  (shadow_cfg.iter_cap),
      .store_check_logicals_i  (shadow_cfg.logicals),
      .store_check_sliding_i   (shadow_cfg.sliding),
      .store_check_osd_i       (shadow_cfg.osd),
      .store_check_erasure_i   (shadow_cfg.erasure),
      .store_check_dem_i       (shadow_cfg.dem),
      .store_check_perm_i      (perm_q[shadow_bank]),
      .check_store_done_o      (check_done),
      .check_store_error_o     (check_error),
      .check_store_view_write_o(view_write),
      .check_store_view_index_o(view_index),
      .check_store_view_edge_o (view_edge)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= COMMIT_IDLE;
    end else begin
      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_start) begin
            commit_state_q <= COMMIT_CHECK;
          end
        end
        COMMIT_CHECK: begin
          if (check_done) begin
            commit_state_q <= commit_switch ? COMMIT_DRAIN : COMMIT_IDLE;
          end
        end
        COMMIT_DRAIN: begin
          if (drain_done) begin
            commit_state_q <= COMMIT_COPY;
          end
        end
        COMMIT_COPY: begin
          if (copy_done) begin
            commit_state_q <= COMMIT_IDLE;
          end
        end
        default: begin
          commit_state_q <= COMMIT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
      configured_q  <= 1'b0;
    end else if (commit_switch) begin
      active_bank_q <= shadow_bank;
      configured_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_code_q <= '0;
    end else if (commit_start) begin
      error_code_q <= '0;
    end else if ((commit_state_q == COMMIT_CHECK) && check_done) begin
      error_code_q <= check_error;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_q  <= 1'b0;
      commit_error_q <= 1'b0;
    end else begin
      commit_done_q  <= copy_done;
      commit_error_q <= (commit_state_q == COMMIT_CHECK) && check_done && !commit_switch;
    end
  end

  // outputs
  assign banks_fields_shadow_cfg_o = shadow_cfg;
  assign banks_access_busy_o = commit_busy;
  assign banks_access_shadow_bank_o = shadow_bank;
  assign banks_table_copy_start_o = flop_copy;
  assign store_cfg_o = cfg_q;
  assign store_active_bank_o = active_bank_q;
  assign store_configured_o = configured_q;
  assign store_job_cycles_o = job_cycles_q;
  assign banks_fields_shadow_perm_o = perm_q[shadow_bank];
  assign store_perm_o = perm_q;
  assign store_view_o = view_q;

  always_comb begin
    store_regfile_status_o = '0;
    store_regfile_status_o.configured = configured_q;
    store_regfile_status_o.busy = commit_busy;
    store_regfile_status_o.active_bank = active_bank_q;
    store_regfile_status_o.commit_done = commit_done_q;
    store_regfile_status_o.commit_error = commit_error_q;
    store_regfile_status_o.error_code = error_code_q;
  end

endmodule
