module tb_throughput_meter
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
  longint unsigned previous_last_beat = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni) begin
      if (s_axis_tvalid_i && !s_axis_tready_i) tb_throughput_state::stall_cycles++;
      if (s_axis_tvalid_i && s_axis_tready_i) begin
        tb_throughput_state::beats++;
        if (s_axis_tlast_i) begin
          if (tb_throughput_state::jobs != 0) begin
            if (tb_throughput_state::min_interval == 0
                || int'(cycle - previous_last_beat) < tb_throughput_state::min_interval)
              tb_throughput_state::min_interval = int'(cycle - previous_last_beat);
            if (int'(cycle - previous_last_beat) > tb_throughput_state::max_interval)
              tb_throughput_state::max_interval = int'(cycle - previous_last_beat);
          end
          previous_last_beat = cycle;
          tb_throughput_state::jobs++;
        end
      end
      if (m_axis_tvalid_i && m_axis_tready_i) tb_throughput_state::decisions++;
    end
  end

endmodule
