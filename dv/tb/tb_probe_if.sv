interface tb_probe_if;

  logic rst_n = 1'b1;
  logic irq;
  logic s_axis_tready;
  logic m_axis_tvalid;

endinterface
