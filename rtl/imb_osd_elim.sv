module imb_osd_elim
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             osd_elim_start_i,
    input logic             osd_elim_abort_i,
    input window_syndrome_t core_elim_residual_i,

    // columns of one candidate group, list order
    input logic        [OSD_GROUPS-1:0] osd_elim_first_i,
    input logic        [OSD_GROUPS-1:0] build_elim_load_i,
    input osd_column_t [ OSD_GROUP-1:0] build_elim_column_i,

    // one candidate a step, then the result
    input  logic                               osd_elim_step_i,
    input  logic                               osd_elim_finish_i,
    input  logic             [OSD_ORDER_W-1:0] osd_elim_order_i,
    output osd_elim_result_t                   elim_sweep_result_o
);

  localparam int unsigned DEP_COUNT_W = $clog2(OSD_ORDER_MAX + 1);
  localparam int unsigned STORE = OSD_GROUPS * OSD_GROUP;
  localparam int unsigned TOP = STORE - OSD_GROUP;

  typedef logic [CHECKS-1:0] column_t;
  typedef logic [K_MAX-1:0] combination_t;

  // lowest set bit, one-hot, by a log-depth prefix or
  function automatic column_t lowest_set(input column_t value);
    column_t below;
    below = value << 1;
    for (int unsigned span = 1; span < CHECKS; span = span << 1) begin
      below = below | (below << span);
    end
    return value & ~below;
  endfunction

  // candidate columns, list position j at 8 (OSD_GROUPS - Q) + j once loaded
  column_t      [        STORE-1:0] column_q;
  combination_t [        STORE-1:0] combination_q;
  logic         [        STORE-1:0] valid_q;
  column_t      [        STORE-1:0] column_d;
  combination_t [        STORE-1:0] combination_d;
  logic         [        STORE-1:0] valid_d;
  logic                             load;
  combination_t [    OSD_GROUP-1:0] load_combination;

  // copy of the storage position that the next step takes
  column_t                          current_q;
  combination_t                     current_combination_q;
  logic                             current_valid_q;
  logic         [   OSD_GROUPS-1:0] valid_first;

  // residual and its combination, x0 once eliminated
  column_t                          residual_q;
  combination_t                     residual_combination_q;

  // first non-pivots and their dependencies
  combination_t [OSD_ORDER_MAX-1:0] dep_q;
  logic         [  DEP_COUNT_W-1:0] dep_count_q;

  logic                             result_valid_q;
  logic                             solved_q;
  logic         [OSD_ORDER_MAX-1:0] dep_valid_q;

  // step
  column_t                          current;
  combination_t                     current_combination;
  logic                             current_valid;
  column_t                          pivot_check;
  logic                             nonpivot;
  logic         [        STORE-1:0] hit;
  logic                             residual_hit;
  logic         [  DEP_COUNT_W-1:0] order_count;

  assign current = current_q;
  assign current_combination = current_combination_q;
  assign current_valid = current_valid_q;

  assign pivot_check = (osd_elim_step_i && current_valid) ? lowest_set(current) : '0;
  assign nonpivot = osd_elim_step_i && current_valid && (current == '0);

  // every earlier pivot check is already clear in the current column, so any set bit qualifies
  always_comb begin
    for (int unsigned position = 0; position < STORE; position++) begin
      hit[position] = |(column_q[position] & pivot_check);
    end
  end

  assign residual_hit = |(residual_q & pivot_check);

  // a loaded group enters at the top while the others move down a group
  assign load = (build_elim_load_i != '0);

  always_comb begin
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      load_combination[offset] = '0;
      for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
        if (build_elim_load_i[group] && (group * OSD_GROUP + offset < K_MAX)) begin
          load_combination[offset][group*OSD_GROUP+offset] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned position = 0; position < STORE; position++) begin
      if (load) begin
        if (position + OSD_GROUP >= STORE) begin
          column_d[position] = column_t'(build_elim_column_i[position-TOP].column);
          combination_d[position] = load_combination[position-TOP];
          valid_d[position] = build_elim_column_i[position-TOP].valid;
        end else begin
          column_d[position] = column_q[position+OSD_GROUP];
          combination_d[position] = combination_q[position+OSD_GROUP];
          valid_d[position] = valid_q[position+OSD_GROUP];
        end
      end else if (position + 1 < STORE) begin
        column_d[position] = column_q[position+1] ^ (hit[position+1] ? current : '0);
        combination_d[position] = combination_q[position+1]
            ^ (hit[position+1] ? current_combination : '0);
        valid_d[position] = valid_q[position+1];
      end else begin
        column_d[position] = '0;
        combination_d[position] = '0;
        valid_d[position] = 1'b0;
      end
    end
  end

  // no enable: the storage moves every cycle, and its contents matter only from the first load
  // to the last step, when every cycle is a load or a step
  always_ff @(posedge clk_i) begin
    column_q <= column_d;
    combination_q <= combination_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (osd_elim_start_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // The copy is loaded from the next storage values at the first group's position, so the step
  // logic starts at a register. That position changes only at a start, long before the first step.
  always_ff @(posedge clk_i) begin
    current_q <= '0;
    current_combination_q <= '0;
    for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
      if (osd_elim_first_i[group]) begin
        current_q <= column_d[group*OSD_GROUP];
        current_combination_q <= combination_d[group*OSD_GROUP];
      end
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
      valid_first[group] = valid_d[group*OSD_GROUP];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
    end else if (osd_elim_start_i) begin
      current_valid_q <= 1'b0;
    end else begin
      current_valid_q <= |(osd_elim_first_i & valid_first);
    end
  end

  // residual
  always_ff @(posedge clk_i) begin
    if (osd_elim_start_i) begin
      residual_q <= column_t'(core_elim_residual_i);
      residual_combination_q <= '0;
    end else if (residual_hit) begin
      residual_q <= residual_q ^ current;
      residual_combination_q <= residual_combination_q ^ current_combination;
    end
  end

  // dependencies of the first non-pivots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dep_count_q <= '0;
    end else if (osd_elim_start_i) begin
      dep_count_q <= '0;
    end else if (nonpivot && (dep_count_q < DEP_COUNT_W'(OSD_ORDER_MAX))) begin
      dep_count_q <= dep_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < OSD_ORDER_MAX; index++) begin
      if (nonpivot && (dep_count_q == DEP_COUNT_W'(index))) begin
        dep_q[index] <= current_combination;
      end
    end
  end

  // result: success, x0 and the dependencies of the sweep
  assign order_count = (DEP_COUNT_W'(osd_elim_order_i) < dep_count_q)
      ? DEP_COUNT_W'(osd_elim_order_i) : dep_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      solved_q <= 1'b0;
      dep_valid_q <= '0;
    end else if (osd_elim_start_i || osd_elim_abort_i) begin
      result_valid_q <= 1'b0;
      solved_q <= 1'b0;
      dep_valid_q <= '0;
    end else begin
      result_valid_q <= osd_elim_finish_i;
      if (osd_elim_finish_i) begin
        solved_q <= (residual_q == '0);
        for (int unsigned index = 0; index < OSD_ORDER_MAX; index++) begin
          dep_valid_q[index] <= (DEP_COUNT_W'(index) < order_count);
        end
      end
    end
  end

  assign elim_sweep_result_o.valid = result_valid_q;
  assign elim_sweep_result_o.solved = solved_q;
  assign elim_sweep_result_o.x0 = residual_combination_q;
  assign elim_sweep_result_o.dep = dep_q;
  assign elim_sweep_result_o.dep_valid = dep_valid_q;

endmodule
