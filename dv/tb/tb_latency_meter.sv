module tb_latency_meter
  import imb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic s_axis_tvalid_i,
  input logic s_axis_tready_i,
  input logic s_axis_tlast_i,
  input logic m_axis_tvalid_i,
  input logic m_axis_tready_i
);

  // pairs each accepted TLAST beat with the next new decision beat, so it is only
  // meaningful when every job of the test ends with TLAST
  longint unsigned cycle = 0;
  longint unsigned close_cycle[$];
  int unsigned latency[$];
  int unsigned worst = 0;
  int unsigned measured = 0;
  bit previous_valid = 1'b0;
  bit previous_handshake = 1'b0;

  function automatic void clear();
    close_cycle.delete();
    latency.delete();
    worst = 0;
    measured = 0;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      close_cycle.delete();
      previous_valid <= 1'b0;
      previous_handshake <= 1'b0;
    end else begin
      if (s_axis_tvalid_i && s_axis_tready_i && s_axis_tlast_i) close_cycle.push_back(cycle);
      if (m_axis_tvalid_i && (!previous_valid || previous_handshake)) begin
        if (close_cycle.size() != 0) begin
          latency.push_back(int'(cycle - close_cycle[0]));
          if (int'(cycle - close_cycle[0]) > worst) worst = int'(cycle - close_cycle[0]);
          measured++;
          void'(close_cycle.pop_front());
        end
      end
      previous_valid <= m_axis_tvalid_i;
      previous_handshake <= m_axis_tvalid_i && m_axis_tready_i;
    end
  end

endmodule
