module imb_fifo_sva #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_valid_i,
    input logic               push_ready_o,
    input logic [  WIDTH-1:0] push_data_i,
    input logic               pop_valid_o,
    input logic               pop_ready_i,
    input logic [  WIDTH-1:0] pop_data_o,
    input logic [COUNT_W-1:0] count_o,
    input logic               full_o
);

  logic               push_taken;
  logic               pop_taken;
  logic [  WIDTH-1:0] expected_q       [DEPTH];
  logic [COUNT_W-1:0] expected_count_q;

  assign push_taken = push_valid_i && push_ready_o;
  assign pop_taken  = pop_valid_o && pop_ready_i;

  // reference queue, kept as a shift register so it shares no pointer logic with the fifo
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_count_q <= '0;
    end else begin
      expected_count_q <= expected_count_q + COUNT_W'(push_taken) - COUNT_W'(pop_taken);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (pop_taken) begin
        if (index + 1 < DEPTH) begin
          expected_q[index] <= expected_q[index+1];
        end
        if (push_taken && (COUNT_W'(index + 1) == expected_count_q)) begin
          expected_q[index] <= push_data_i;
        end
      end else if (push_taken && (COUNT_W'(index) == expected_count_q)) begin
        expected_q[index] <= push_data_i;
      end
    end
  end

  // flow control
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_taken |-> (count_o < COUNT_W'(DEPTH)));

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_taken |-> (count_o != '0));

  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o == (count_o == COUNT_W'(DEPTH)));

  a_ready_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_o == !full_o);

  a_valid_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_o != '0));

  // occupancy
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH));

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> count_o == $past(
      count_o
  ) + COUNT_W'($past(
      push_taken
  )) - COUNT_W'($past(
      pop_taken
  )));

  a_count_matches_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == expected_count_q);

  // data order
  a_pop_data_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_taken |-> (pop_data_o == expected_q[0]));

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_o && pop_taken);

  c_push_and_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_taken && pop_taken);

endmodule
