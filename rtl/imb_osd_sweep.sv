module imb_osd_sweep
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic osd_sweep_start_i,
    input logic osd_sweep_abort_i,

    // elimination result and the records in list order
    input osd_elim_result_t             elim_sweep_result_i,
    input osd_record_t      [K_MAX-1:0] build_sweep_record_i,

    // winner, then its logical parity one cycle later
    output logic [       K_MAX-1:0] sweep_build_winner_o,
    output logic                    sweep_osd_solved_o,
    output logic [  OSD_COST_W-1:0] sweep_osd_cost_o,
    output logic [CORRECTION_W-1:0] sweep_osd_correction_o
);

  localparam int unsigned PAIRS = OSD_SOLUTIONS - 1 - OSD_ORDER_MAX;
  localparam int unsigned PARTIAL_W = OSD_KEY_W + $clog2(OSD_GROUP);

  typedef logic [K_MAX-1:0] solution_t;

  // pairs (a, b) in sweep order
  function automatic int unsigned pair_first(input int unsigned pair);
    int unsigned count;
    pair_first = 0;
    count = 0;
    for (int unsigned a = 0; a < OSD_ORDER_MAX; a++) begin
      for (int unsigned b = a + 1; b < OSD_ORDER_MAX; b++) begin
        if (count == pair) begin
          pair_first = a;
        end
        count++;
      end
    end
  endfunction

  function automatic int unsigned pair_second(input int unsigned pair);
    int unsigned count;
    pair_second = 0;
    count = 0;
    for (int unsigned a = 0; a < OSD_ORDER_MAX; a++) begin
      for (int unsigned b = a + 1; b < OSD_ORDER_MAX; b++) begin
        if (count == pair) begin
          pair_second = b;
        end
        count++;
      end
    end
  endfunction

  // solutions
  solution_t [OSD_SOLUTIONS-1:0]                                solution;
  logic      [OSD_SOLUTIONS-1:0]                                solution_valid;

  // stage 1: sums of each group of eight keys
  logic                                                         sweep_s1_valid_q;
  logic      [OSD_SOLUTIONS-1:0]                                solution_valid_s1_q;
  logic      [OSD_SOLUTIONS-1:0][OSD_GROUPS-1:0][PARTIAL_W-1:0] partial_s1;
  logic      [OSD_SOLUTIONS-1:0][OSD_GROUPS-1:0][PARTIAL_W-1:0] partial_s1_q;

  // stage 2: costs
  logic                                                         sweep_s2_valid_q;
  logic      [OSD_SOLUTIONS-1:0]                                solution_valid_s2_q;
  logic      [OSD_SOLUTIONS-1:0][OSD_COST_W-1:0]                cost_s1;
  logic      [OSD_SOLUTIONS-1:0][OSD_COST_W-1:0]                cost_s2_q;

  // stage 3: least cost, the earliest of equal costs
  logic                                                         sweep_s3_valid_q;
  logic      [OSD_SOLUTIONS-1:0]                                best_s2;
  solution_t                                                    best_solution_s2;
  logic      [   OSD_COST_W-1:0]                                best_cost_s2;
  solution_t                                                    winner_s3_q;
  logic                                                         solved_s3_q;
  logic      [   OSD_COST_W-1:0]                                cost_s3_q;

  // stage 4: logical parity of the winner
  logic      [ CORRECTION_W-1:0]                                correction_s4;
  logic      [ CORRECTION_W-1:0]                                correction_s4_q;

  always_comb begin
    solution[0] = elim_sweep_result_i.x0;
    solution_valid[0] = 1'b1;
    for (int unsigned a = 0; a < OSD_ORDER_MAX; a++) begin
      solution[1+a] = elim_sweep_result_i.x0 ^ elim_sweep_result_i.dep[a];
      solution_valid[1+a] = elim_sweep_result_i.dep_valid[a];
    end
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      solution[1+OSD_ORDER_MAX+pair] = elim_sweep_result_i.x0 ^
          elim_sweep_result_i.dep[pair_first(pair)] ^ elim_sweep_result_i.dep[pair_second(pair)];
      solution_valid[1+OSD_ORDER_MAX+pair] = elim_sweep_result_i.dep_valid[pair_second(pair)];
    end
  end

  // stage 1
  always_comb begin
    for (int unsigned index = 0; index < OSD_SOLUTIONS; index++) begin
      for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
        partial_s1[index][group] = '0;
        for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
          if (group * OSD_GROUP + offset < K_MAX) begin
            if (solution[index][group*OSD_GROUP+offset]) begin
              partial_s1[index][group] = partial_s1[index][group]
                  + PARTIAL_W'(build_sweep_record_i[group*OSD_GROUP+offset].key);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solution_valid_s1_q <= '0;
    end else if (elim_sweep_result_i.valid) begin
      solution_valid_s1_q <= solution_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (elim_sweep_result_i.valid) begin
      partial_s1_q <= partial_s1;
    end
  end

  // stage 2
  always_comb begin
    for (int unsigned index = 0; index < OSD_SOLUTIONS; index++) begin
      cost_s1[index] = '0;
      for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
        cost_s1[index] = cost_s1[index] + OSD_COST_W'(partial_s1_q[index][group]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solution_valid_s2_q <= '0;
    end else if (sweep_s1_valid_q) begin
      solution_valid_s2_q <= solution_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_s1_valid_q) begin
      cost_s2_q <= cost_s1;
    end
  end

  // stage 3: every pair compared at once, an earlier solution wins a tie
  always_comb begin
    for (int unsigned index = 0; index < OSD_SOLUTIONS; index++) begin
      best_s2[index] = solution_valid_s2_q[index];
      for (int unsigned other = 0; other < OSD_SOLUTIONS; other++) begin
        if (other < index) begin
          if (solution_valid_s2_q[other] && (cost_s2_q[other] <= cost_s2_q[index])) begin
            best_s2[index] = 1'b0;
          end
        end else if (other > index) begin
          if (solution_valid_s2_q[other] && (cost_s2_q[other] < cost_s2_q[index])) begin
            best_s2[index] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    best_solution_s2 = '0;
    best_cost_s2 = '0;
    for (int unsigned index = 0; index < OSD_SOLUTIONS; index++) begin
      if (best_s2[index]) begin
        best_solution_s2 = best_solution_s2 | solution[index];
        best_cost_s2 = best_cost_s2 | cost_s2_q[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_s2_valid_q) begin
      winner_s3_q <= elim_sweep_result_i.solved ? best_solution_s2 : '0;
      cost_s3_q   <= elim_sweep_result_i.solved ? best_cost_s2 : '0;
    end
  end

  // stage 4
  always_comb begin
    correction_s4 = '0;
    for (int unsigned position = 0; position < K_MAX; position++) begin
      if (winner_s3_q[position]) begin
        correction_s4 = correction_s4 ^ build_sweep_record_i[position].logical;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_s3_valid_q) begin
      correction_s4_q <= correction_s4;
    end
  end

  // pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_s1_valid_q <= 1'b0;
      sweep_s2_valid_q <= 1'b0;
      sweep_s3_valid_q <= 1'b0;
      solved_s3_q <= 1'b0;
    end else if (osd_sweep_start_i || osd_sweep_abort_i) begin
      sweep_s1_valid_q <= 1'b0;
      sweep_s2_valid_q <= 1'b0;
      sweep_s3_valid_q <= 1'b0;
      solved_s3_q <= 1'b0;
    end else begin
      sweep_s1_valid_q <= elim_sweep_result_i.valid;
      sweep_s2_valid_q <= sweep_s1_valid_q;
      sweep_s3_valid_q <= sweep_s2_valid_q;
      if (sweep_s2_valid_q) begin
        solved_s3_q <= elim_sweep_result_i.solved;
      end
    end
  end

  assign sweep_build_winner_o = winner_s3_q;
  assign sweep_osd_solved_o = solved_s3_q;
  assign sweep_osd_cost_o = cost_s3_q;
  assign sweep_osd_correction_o = correction_s4_q;

endmodule
