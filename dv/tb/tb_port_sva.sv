module tb_port_sva
  import imb_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   psel_i,
  input logic                   penable_i,
  input logic [APB_ADDR_W-1:0]  paddr_i,
  input logic                   pready_i,
  input logic                   pslverr_i,
  input logic                   irq_i,
  input logic                   s_axis_tvalid_i,
  input logic                   s_axis_tready_i,
  input logic                   m_axis_tvalid_i,
  input logic                   m_axis_tready_i,
  input logic [AXIS_DATA_W-1:0] m_axis_tdata_i,
  input logic                   m_axis_tlast_i
);

  // no port takes a transfer while the block is in reset
  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready_i && !m_axis_tvalid_i && !pready_i)
  else tb_pkg::tb_error("port: a handshake signal is high in reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({s_axis_tready_i, m_axis_tvalid_i, pready_i, irq_i}))
  else tb_pkg::tb_error("port: unknown value on a control output");

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && pready_i |-> !$isunknown(pslverr_i))
  else tb_pkg::tb_error("port: PSLVERR unknown in the access phase");

  // decision stream
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axis_tvalid_i && !m_axis_tready_i |=> m_axis_tvalid_i && $stable(m_axis_tdata_i))
  else tb_pkg::tb_error("port: decision beat withdrawn or changed before TREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_i |-> m_axis_tlast_i)
  else tb_pkg::tb_error("port: decision beat without TLAST");

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_i |-> !$isunknown(m_axis_tdata_i))
  else tb_pkg::tb_error("port: unknown bits in a decision beat");

endmodule
