module imb_scheduler
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job control
    input logic                                    core_sched_start_i,
    input logic                                    core_sched_sweep_i,
    input logic                                    core_sched_stop_i,
    input logic                                    core_sched_carry_i,
    input logic       [  MB_W-1:0]                 core_sched_mb_i,
    input logic       [ITER_W-1:0]                 core_sched_cap_i,
    input logic       [MB_MAX-1:0][      NB_MAX:0] core_sched_mask_i,
    input row_slots_t [MB_MAX-1:0]                 core_sched_rows_i,
    input logic       [MB_MAX-1:0][PERM_SLOTS-1:0] core_sched_perm_i,

    // carry sweep: retained rows and their commit-masked slot valid bits
    input logic [MB_MAX-1:0]            core_sched_carry_skip_i,
    input logic [MB_MAX-1:0][SLOTS-1:0] core_sched_carry_valid_i,

    // issue, stage 1
    output logic                    sched_core_valid_s1_o,
    output logic       [ ROW_W-1:0] sched_core_layer_s1_o,
    output logic       [ITER_W-1:0] sched_core_iter_s1_o,
    output logic                    sched_core_first_s1_o,
    output logic                    sched_core_last_s1_o,
    output logic                    sched_core_sweep_s1_o,
    output logic                    sched_core_carry_s1_o,
    output row_slots_t              sched_core_row_s1_o
);

  // The pick is made one cycle ahead and registered, so the history seen by the
  // pick holds the registered issue itself plus the D-2 issues before it.
  localparam int unsigned HISTORY = PIPE_DEPTH - 1;
  // block-column masks end with the bit of the DEM word
  localparam int unsigned MASK_W = NB_MAX + 1;
  localparam int unsigned SCORE_W = $clog2(MASK_W + 1);

  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_RUN,
    SCHED_HOLD,
    SCHED_SWEEP,
    SCHED_CARRY
  } sched_state_e;

  function automatic logic [SCORE_W-1:0] popcount(input logic [MASK_W-1:0] bits);
    logic [SCORE_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < MASK_W; i++) begin
      count = count + SCORE_W'(bits[i]);
    end
    return count;
  endfunction

  sched_state_e                            state_q;
  logic         [ ITER_W-1:0]              iter_q;
  logic         [ MB_MAX-1:0]              issued_q;
  logic         [HISTORY-1:0]              history_valid_q;
  logic         [HISTORY-1:0][  ROW_W-1:0] history_layer_q;
  logic         [HISTORY-1:0][ MASK_W-1:0] history_mask_q;
  logic         [ ITER_W-1:0]              issue_iter_q;
  logic                                    issue_first_q;
  logic                                    issue_last_q;
  logic                                    issue_sweep_q;
  logic                                    issue_carry_q;
  row_slots_t                              issue_row_q;
  logic                                    carry_armed_q;

  logic                                    carrying;
  logic                                    picking;
  logic         [ MB_MAX-1:0]              carry_next;
  row_slots_t   [ MB_MAX-1:0]              pick_rows;
  logic         [ MB_MAX-1:0]              row_active;
  logic         [ MB_MAX-1:0]              row_recent;
  logic         [ MASK_W-1:0]              recent_mask;
  logic         [ MB_MAX-1:0]              eligible;
  logic         [ MB_MAX-1:0][SCORE_W-1:0] score;
  logic         [ MB_MAX-1:0]              pick_onehot;
  logic                                    pick_valid;
  logic         [  ROW_W-1:0]              pick_layer;
  logic         [ MASK_W-1:0]              pick_mask;
  row_slots_t                              pick_row;
  logic         [ MB_MAX-1:0]              row_left;
  logic                                    pick_last;

  // The carry sweep ignores the stop, which stays set after a converged verdict.
  assign carrying = (state_q == SCHED_CARRY);
  assign picking = (((state_q == SCHED_RUN) || (state_q == SCHED_SWEEP)) && !core_sched_stop_i) || carrying;

  // recent issues
  always_comb begin
    recent_mask = '0;
    row_recent  = '0;
    for (int unsigned h = 0; h < HISTORY; h++) begin
      if (history_valid_q[h]) begin
        recent_mask = recent_mask | history_mask_q[h];
      end
    end
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      for (int unsigned h = 0; h < HISTORY; h++) begin
        if (history_valid_q[h] && (history_layer_q[h] == ROW_W'(r))) begin
          row_recent[r] = 1'b1;
        end
      end
    end
  end

  // eligibility and overlap
  // A carry issue never writes back, so the carry sweep skips the hazard check
  // and takes its rows in order, one a cycle.
  for (genvar r = 0; r < MB_MAX; r++) begin : g_row
    if (r == 0) begin : g_first
      assign carry_next[r] = 1'b1;
    end else begin : g_next
      assign carry_next[r] = issued_q[r-1];
    end
    assign row_active[r] = (MB_W'(r) < core_sched_mb_i);
    assign eligible[r] = picking && row_active[r] && !issued_q[r] && (carrying ? carry_next[r] : !row_recent[r]);
    assign score[r] = popcount(core_sched_mask_i[r] & recent_mask);
  end

  // masked slot valid bits for the carry, chosen ahead of the issue register
  // A permutation slot position names the DEM word, so stage 1 reads it through the crossbar.
  always_comb begin
    pick_rows = core_sched_rows_i;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      for (int unsigned k = 0; k < PERM_SLOTS; k++) begin
        if (core_sched_perm_i[r][k]) begin
          pick_rows[r][PERM_FIRST_SLOT+k].col = COL_W'(DEM_COL);
        end
      end
    end
    if (carrying) begin
      for (int unsigned r = 0; r < MB_MAX; r++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          pick_rows[r][slot].valid = core_sched_carry_valid_i[r][slot];
        end
      end
    end
  end

  // least overlap, lowest index on a tie
  // Every pair of layers is compared at once, so the pick is one level of
  // compares and an AND, not a tree of selections.
  always_comb begin
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      pick_onehot[r] = eligible[r];
      for (int unsigned other = 0; other < MB_MAX; other++) begin
        if (other < r) begin
          pick_onehot[r] = pick_onehot[r] && (!eligible[other] || (score[r] < score[other]));
        end else if (other > r) begin
          pick_onehot[r] = pick_onehot[r] && (!eligible[other] || (score[r] <= score[other]));
        end
      end
    end
  end

  assign pick_valid = |eligible;

  // one-hot and-or reads of the picked layer
  always_comb begin
    pick_layer = '0;
    pick_mask  = '0;
    pick_row   = '0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      if (pick_onehot[r]) begin
        pick_layer = pick_layer | ROW_W'(r);
        pick_mask  = pick_mask | core_sched_mask_i[r];
        pick_row   = pick_row | pick_rows[r];
      end
    end
  end

  // A pick is always an active layer not yet issued, so it is the last one
  // exactly when it is the only such layer left.
  assign row_left  = row_active & ~issued_q;
  assign pick_last = (row_left != '0) && ((row_left & (row_left - 1'b1)) == '0);

  // iteration state
  // A carry asked for with the cap's sweep waits for the sweep's last pick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SCHED_IDLE;
      iter_q   <= '0;
      issued_q <= '0;
    end else begin
      if (core_sched_start_i) begin
        state_q  <= SCHED_RUN;
        iter_q   <= ITER_W'(1);
        issued_q <= '0;
      end else if (core_sched_carry_i && !core_sched_sweep_i) begin
        state_q  <= SCHED_CARRY;
        issued_q <= core_sched_carry_skip_i;
      end else if (core_sched_stop_i && !carrying) begin
        state_q <= SCHED_IDLE;
      end else if ((state_q == SCHED_HOLD) && core_sched_sweep_i) begin
        state_q  <= SCHED_SWEEP;
        iter_q   <= iter_q + 1'b1;
        issued_q <= '0;
      end else if (pick_valid && pick_last) begin
        issued_q <= '0;
        if (carrying) begin
          state_q <= SCHED_IDLE;
        end else if ((state_q == SCHED_SWEEP) && carry_armed_q) begin
          state_q  <= SCHED_CARRY;
          issued_q <= core_sched_carry_skip_i;
        end else if (state_q == SCHED_SWEEP) begin
          state_q <= SCHED_IDLE;
        end else if (iter_q >= core_sched_cap_i) begin
          state_q <= SCHED_HOLD;
        end else begin
          iter_q <= iter_q + 1'b1;
        end
      end else if (pick_valid) begin
        issued_q <= issued_q | pick_onehot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_armed_q <= 1'b0;
    end else if (core_sched_start_i || carrying) begin
      carry_armed_q <= 1'b0;
    end else if ((state_q == SCHED_HOLD) && core_sched_sweep_i) begin
      carry_armed_q <= core_sched_carry_i;
    end
  end

  // issue register and history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else if (core_sched_start_i) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= HISTORY'({history_valid_q, pick_valid});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_layer_q <= '0;
      history_mask_q  <= '0;
    end else begin
      history_layer_q <= (HISTORY * ROW_W)'({history_layer_q, pick_layer});
      history_mask_q  <= (HISTORY * MASK_W)'({history_mask_q, pick_mask});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_iter_q  <= '0;
      issue_first_q <= 1'b0;
      issue_last_q  <= 1'b0;
      issue_sweep_q <= 1'b0;
      issue_carry_q <= 1'b0;
    end else if (pick_valid) begin
      issue_iter_q  <= iter_q;
      issue_first_q <= (issued_q == '0);
      issue_last_q  <= pick_last;
      issue_sweep_q <= (state_q == SCHED_SWEEP);
      issue_carry_q <= carrying;
    end
  end

  // slot row of the picked layer, so stage 1 starts from a register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_row_q <= '0;
    end else if (pick_valid) begin
      issue_row_q <= pick_row;
    end
  end

  assign sched_core_valid_s1_o = history_valid_q[0] && (issue_carry_q || !core_sched_stop_i);
  assign sched_core_layer_s1_o = history_layer_q[0];
  assign sched_core_iter_s1_o  = issue_iter_q;
  assign sched_core_first_s1_o = issue_first_q;
  assign sched_core_last_s1_o  = issue_last_q;
  assign sched_core_sweep_s1_o = issue_sweep_q;
  assign sched_core_carry_s1_o = issue_carry_q;
  assign sched_core_row_s1_o   = issue_row_q;

endmodule
