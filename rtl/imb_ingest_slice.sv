module imb_ingest_slice #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic store_configured_i,

    // port side
    input  logic             port_slice_valid_i,
    output logic             port_slice_ready_o,
    input  logic [WIDTH-1:0] port_slice_data_i,

    // ingest side
    output logic             slice_ingest_valid_o,
    input  logic             ingest_slice_ready_i,
    output logic [WIDTH-1:0] slice_ingest_data_o
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] head_q;
  logic [  WIDTH-1:0] head_d;
  logic               head_en;
  logic [  WIDTH-1:0] spare_q;
  logic               spare_en;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               count_en;
  logic [COUNT_W-1:0] count_next;
  logic               ready_q;
  logic               ready_d;
  logic               push;
  logic               pop;

  assign push = port_slice_valid_i && ready_q;
  assign pop = slice_ingest_valid_o && ingest_slice_ready_i;

  // occupancy
  assign count_en = (push != pop);
  assign count_d = push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  // registered ready
  // TREADY is computed from the occupancy after this cycle. A full slice at the
  // start of a cycle therefore never meets a push.
  assign count_next = count_en ? count_d : count_q;
  assign ready_d = store_configured_i && (count_next < COUNT_W'(DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // entries
  assign head_en  = (push && ((count_q == '0) || pop)) || (pop && (count_q == COUNT_W'(DEPTH)));
  assign head_d   = (count_q == COUNT_W'(DEPTH)) ? spare_q : port_slice_data_i;
  assign spare_en = push && !pop && (count_q != '0);

  always_ff @(posedge clk_i) begin
    if (head_en) begin
      head_q <= head_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spare_en) begin
      spare_q <= port_slice_data_i;
    end
  end

  assign port_slice_ready_o   = ready_q;
  assign slice_ingest_valid_o = (count_q != '0);
  assign slice_ingest_data_o  = head_q;

endmodule
