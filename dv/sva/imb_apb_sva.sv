module imb_apb_sva #(
    parameter int unsigned ADDR_W   = 14,
    parameter int unsigned DATA_W   = 32,
    parameter int unsigned MAX_WAIT = 256
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic [  DATA_W-1:0] prdata,
    input logic                pready,
    input logic                pslverr
);

  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 1);

  logic              setup;
  logic              access;
  logic              complete;
  logic [WAIT_W-1:0] wait_count_q;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign complete = access && pready;

  // wait states of the current access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if (access && !pready) begin
      if (wait_count_q != WAIT_W'(MAX_WAIT)) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end else begin
      wait_count_q <= '0;
    end
  end

  // requester: setup then access
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({psel, penable}))
  else $error("apb select or enable unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel |-> !$isunknown(
      {paddr, pwrite}
  ) && (!pwrite || !$isunknown(
      {pwdata, pstrb}
  )))
  else $error("apb request unknown while selected");

  assert property (@(posedge clk_i) disable iff (!rst_ni) penable |-> psel)
  else $error("penable without psel");

  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access)
  else $error("setup not followed by access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) complete |=> !penable)
  else $error("penable held after the transfer completed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && !complete |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ))
  else $error("address or control changed during a transfer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && pwrite && !complete |=> $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("write data changed during a transfer");

  // completer: ready and error
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> !$isunknown(pready))
  else $error("pready unknown in access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) complete |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("response unknown at completion");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr |-> complete)
  else $error("pslverr outside the completing cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count_q != WAIT_W'(MAX_WAIT))
  else $error("apb access waited too long");

  assert property (@(posedge clk_i) !rst_ni |-> !pready && !pslverr)
  else $error("pready or pslverr high in reset");

  // transfers seen
  cover property (@(posedge clk_i) disable iff (!rst_ni) complete && pwrite && pslverr);

  cover property (@(posedge clk_i) disable iff (!rst_ni) access && !pready ##1 complete);

  cover property (@(posedge clk_i) disable iff (!rst_ni) complete ##1 setup);

endmodule
