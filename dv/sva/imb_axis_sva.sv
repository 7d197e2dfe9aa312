module imb_axis_sva #(
    parameter int unsigned DATA_W          = 64,
    parameter int unsigned USER_W          = 1,
    parameter bit          RESET_VALID_LOW = 1'b0,
    parameter bit          RESET_READY_LOW = 1'b0
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  // known handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tvalid))
  else $error("tvalid unknown out of reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tready))
  else $error("tready unknown out of reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("payload unknown while tvalid");

  // valid held and payload stable until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid)
  else $error("tvalid dropped before tready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("payload changed before tready");

  // reset levels
  if (RESET_VALID_LOW) begin : g_reset_valid
    assert property (@(posedge clk_i) !rst_ni |-> !tvalid)
    else $error("tvalid high in reset");
  end

  if (RESET_READY_LOW) begin : g_reset_ready
    assert property (@(posedge clk_i) !rst_ni |-> !tready)
    else $error("tready high in reset");
  end

  // stalls and transfers seen
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid && tready && tlast);

  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready ##1 tvalid && tready);

endmodule
