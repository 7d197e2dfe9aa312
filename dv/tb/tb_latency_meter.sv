module tb_latency_meter
  import imb_pkg::*;
  import tb_env_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic s_axis_tvalid_i,
  input logic s_axis_tready_i,
  input logic s_axis_tlast_i,
  input logic m_axis_tvalid_i,
  input logic m_axis_tready_i
);

  longint unsigned cycle = 0;
  bit previous_valid = 1'b0;
  bit previous_handshake = 1'b0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      tb_latency_state::close_cycle.delete();
      previous_valid <= 1'b0;
      previous_handshake <= 1'b0;
    end else begin
      if (s_axis_tvalid_i && s_axis_tready_i && s_axis_tlast_i) tb_latency_state::close_cycle.push_back(cycle);
      if (m_axis_tvalid_i && (!previous_valid || previous_handshake)) begin
        if (tb_latency_state::close_cycle.size() != 0) begin
          tb_latency_state::latency.push_back(int'(cycle - tb_latency_state::close_cycle[0]));
          if (int'(cycle - tb_latency_state::close_cycle[0]) > tb_latency_state::worst)
            tb_latency_state::worst = int'(cycle - tb_latency_state::close_cycle[0]);
          tb_latency_state::measured++;
          void'(tb_latency_state::close_cycle.pop_front());
        end
      end
      previous_valid <= m_axis_tvalid_i;
      previous_handshake <= m_axis_tvalid_i && m_axis_tready_i;
    end
  end

endmodule
