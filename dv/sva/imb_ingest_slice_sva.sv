module imb_ingest_slice_sva #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             store_configured_i,
    input logic             port_slice_valid_i,
    input logic             port_slice_ready_o,
    input logic [WIDTH-1:0] port_slice_data_i,
    input logic             slice_ingest_valid_o,
    input logic             ingest_slice_ready_i,
    input logic [WIDTH-1:0] slice_ingest_data_o
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2);

  logic               push_taken;
  logic               pop_taken;
  logic               configured_q;
  logic [COUNT_W-1:0] expected_count_q;
  logic [  WIDTH-1:0] expected_q       [DEPTH];

  assign push_taken = port_slice_valid_i && port_slice_ready_o;
  assign pop_taken  = slice_ingest_valid_o && ingest_slice_ready_i;

  // reference queue
  // The count is one bit wider than the slice needs, so an overflow shows as
  // a count of three instead of wrapping.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_count_q <= '0;
      configured_q <= 1'b0;
    end else begin
      expected_count_q <= expected_count_q + COUNT_W'(push_taken) - COUNT_W'(pop_taken);
      configured_q <= store_configured_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_taken) begin
      expected_q[0] <= expected_q[1];
      if (push_taken && (expected_count_q == COUNT_W'(1))) begin
        expected_q[0] <= port_slice_data_i;
      end
      if (push_taken && (expected_count_q == COUNT_W'(2))) begin
        expected_q[1] <= port_slice_data_i;
      end
    end else if (push_taken && (expected_count_q < COUNT_W'(DEPTH))) begin
      expected_q[expected_count_q[0]] <= port_slice_data_i;
    end
  end

  // occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) expected_count_q <= COUNT_W'(DEPTH))
  else $error("slice holds more than two beats");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid_o == (expected_count_q != '0))
  else $error("slice head valid disagrees with the beats held");

  // beats leave in order, none lost or duplicated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid_o |-> (slice_ingest_data_o == expected_q[0]))
  else $error("beat at the slice head out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ingest_valid_o && !ingest_slice_ready_i |=> slice_ingest_valid_o && $stable(
      slice_ingest_data_o
  ))
  else $error("beat at the slice head changed before it was taken");

  // registered ready
  assert property (@(posedge clk_i) !rst_ni |-> !port_slice_ready_o)
  else $error("tready high in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_configured_i |-> !port_slice_ready_o)
  else $error("tready high before the first good commit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    port_slice_ready_o == (configured_q && (expected_count_q < COUNT_W'(DEPTH))))
  else $error("tready differs from the occupancy at the start of the cycle");

  // full slice and a long-held head
  cover property (@(posedge clk_i) disable iff (!rst_ni) expected_count_q == COUNT_W'(DEPTH));

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (expected_count_q == COUNT_W'(DEPTH)) && port_slice_valid_i && !port_slice_ready_o);

  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (slice_ingest_valid_o && !ingest_slice_ready_i) [* 4] ##1 pop_taken);

  cover property (@(posedge clk_i) disable iff (!rst_ni) push_taken && pop_taken);

endmodule
