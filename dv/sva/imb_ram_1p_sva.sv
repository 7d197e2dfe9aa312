module imb_ram_1p_sva #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk_i,
  input logic              req_i,
  input logic              we_i,
  input logic [ADDR_W-1:0] addr_i,
  // data and mask are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [WIDTH-1:0]  wdata_i,
  input logic [WIDTH-1:0]  wmask_i,
  input logic [WIDTH-1:0]  rdata_o
  /* verilator lint_on UNUSEDSIGNAL */
);

  // request controls known, address in range
  a_req_known :
  assert property (@(posedge clk_i) !$isunknown(req_i));

  a_controls_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));

  a_addr_in_range :
  assert property (@(posedge clk_i) req_i |-> (int'(addr_i) < DEPTH));

endmodule
