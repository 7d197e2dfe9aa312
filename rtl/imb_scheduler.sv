module imb_scheduler
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job control
    input logic                          core_sched_start_i,
    input logic                          core_sched_sweep_i,
    input logic                          core_sched_stop_i,
    input logic [  MB_W-1:0]             core_sched_mb_i,
    input logic [ITER_W-1:0]             core_sched_cap_i,
    input logic [MB_MAX-1:0][NB_MAX-1:0] core_sched_mask_i,

    // issue, stage 1
    output logic              sched_core_valid_s1_o,
    output logic [ ROW_W-1:0] sched_core_layer_s1_o,
    output logic [ITER_W-1:0] sched_core_iter_s1_o,
    output logic              sched_core_first_s1_o,
    output logic              sched_core_last_s1_o,
    output logic              sched_core_sweep_s1_o
);

  // The pick is made one cycle ahead and registered, so the history seen by the
  // pick holds the registered issue itself plus the D-2 issues before it.
  localparam int unsigned HISTORY = PIPE_DEPTH - 1;
  localparam int unsigned LEVELS = (MB_MAX > 1) ? $clog2(MB_MAX) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned SCORE_W = $clog2(NB_MAX + 1);

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_RUN,
    SCHED_HOLD,
    SCHED_SWEEP
  } sched_state_e;

  typedef struct packed {
    logic               valid;
    logic [SCORE_W-1:0] score;
    logic [ROW_W-1:0]   layer;
  } candidate_t;

  function automatic logic [SCORE_W-1:0] popcount(input logic [NB_MAX-1:0] bits);
    logic [SCORE_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < NB_MAX; i++) begin
      count = count + SCORE_W'(bits[i]);
    end
    return count;
  endfunction

  function automatic candidate_t better(input candidate_t low, input candidate_t high);
    return (low.valid && (!high.valid || low.score <= high.score)) ? low : high;
  endfunction

  sched_state_e                            state_q;
  logic         [ ITER_W-1:0]              iter_q;
  logic         [ MB_MAX-1:0]              issued_q;
  logic         [HISTORY-1:0]              history_valid_q;
  logic         [HISTORY-1:0][  ROW_W-1:0] history_layer_q;
  logic         [HISTORY-1:0][ NB_MAX-1:0] history_mask_q;
  logic         [ ITER_W-1:0]              issue_iter_q;
  logic                                    issue_first_q;
  logic                                    issue_last_q;
  logic                                    issue_sweep_q;

  logic                                    picking;
  logic         [ MB_MAX-1:0]              row_active;
  logic         [ MB_MAX-1:0]              row_recent;
  logic         [ NB_MAX-1:0]              recent_mask;
  logic         [ MB_MAX-1:0]              eligible;
  logic         [ MB_MAX-1:0][SCORE_W-1:0] score;
  // the winning score is only compared inside the tree
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t                              pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ MB_MAX-1:0]              pick_onehot;
  logic                                    pick_last;

  assign picking = ((state_q == SCHED_RUN) || (state_q == SCHED_SWEEP)) && !core_sched_stop_i;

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
  for (genvar r = 0; r < MB_MAX; r++) begin : g_row
    assign row_active[r] = (MB_W'(r) < core_sched_mb_i);
    assign eligible[r] = picking && row_active[r] && !issued_q[r] && !row_recent[r];
    assign score[r] = popcount(core_sched_mask_i[r] & recent_mask);
  end

  // least overlap, lowest index on a tie
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    candidate_t [(LEAVES>>level)-1:0] node;

    if (level == 0) begin : g_leaf
      for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_node
        if (leaf < MB_MAX) begin : g_used
          assign node[leaf] = '{valid: eligible[leaf], score: score[leaf], layer: ROW_W'(leaf)};
        end else begin : g_pad
          assign node[leaf] = '0;
        end
      end
    end else begin : g_merge
      for (genvar n = 0; n < (LEAVES >> level); n++) begin : g_node
        assign node[n] = better(g_level[level-1].node[2*n], g_level[level-1].node[2*n+1]);
      end
    end
  end

  assign pick = g_level[LEVELS].node[0];

  always_comb begin
    pick_onehot = '0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      pick_onehot[r] = pick.valid && (pick.layer == ROW_W'(r));
    end
  end

  assign pick_last = (((issued_q | pick_onehot) & row_active) == row_active);

  // iteration state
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
      end else if (core_sched_stop_i) begin
        state_q <= SCHED_IDLE;
      end else if ((state_q == SCHED_HOLD) && core_sched_sweep_i) begin
        state_q  <= SCHED_SWEEP;
        iter_q   <= iter_q + 1'b1;
        issued_q <= '0;
      end else if (pick.valid && pick_last) begin
        issued_q <= '0;
        if (state_q == SCHED_SWEEP) begin
          state_q <= SCHED_IDLE;
        end else if (iter_q >= core_sched_cap_i) begin
          state_q <= SCHED_HOLD;
        end else begin
          iter_q <= iter_q + 1'b1;
        end
      end else if (pick.valid) begin
        issued_q <= issued_q | pick_onehot;
      end
    end
  end

  // issue register and history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else if (core_sched_start_i) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= HISTORY'({history_valid_q, pick.valid});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_layer_q <= '0;
      history_mask_q  <= '0;
    end else begin
      history_layer_q <= (HISTORY * ROW_W)'({history_layer_q, pick.layer});
      history_mask_q  <= (HISTORY * NB_MAX)'({history_mask_q, core_sched_mask_i[pick.layer]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_iter_q  <= '0;
      issue_first_q <= 1'b0;
      issue_last_q  <= 1'b0;
      issue_sweep_q <= 1'b0;
    end else if (pick.valid) begin
      issue_iter_q  <= iter_q;
      issue_first_q <= (issued_q == '0);
      issue_last_q  <= pick_last;
      issue_sweep_q <= (state_q == SCHED_SWEEP);
    end
  end

  assign sched_core_valid_s1_o = history_valid_q[0] && !core_sched_stop_i;
  assign sched_core_layer_s1_o = history_layer_q[0];
  assign sched_core_iter_s1_o  = issue_iter_q;
  assign sched_core_first_s1_o = issue_first_q;
  assign sched_core_last_s1_o  = issue_last_q;
  assign sched_core_sweep_s1_o = issue_sweep_q;

endmodule
