module imb_top_sva
  import imb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input table_req_t conf_store_support_req,
    input table_req_t osd_store_support_req,
    input table_req_t support_store_req
);

  // one reader of the support port at a time
  a_support_one_reader :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(conf_store_support_req.valid && osd_store_support_req.valid));

  a_support_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    support_store_req.valid == (conf_store_support_req.valid || osd_store_support_req.valid));

endmodule
