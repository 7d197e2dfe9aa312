module tb_throughput_meter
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

  longint unsigned cycle = 0;
  int unsigned stall_cycles = 0;
  int unsigned beats = 0;
  int unsigned jobs = 0;
  int unsigned decisions = 0;
  longint unsigned previous_last_beat = 0;
  int unsigned min_interval = 0;
  int unsigned max_interval = 0;

  function automatic void clear();
    stall_cycles = 0;
    beats = 0;
    jobs = 0;
    decisions = 0;
    min_interval = 0;
    max_interval = 0;
  endfunction

  function automatic void report();
    tb_pkg::tb_info($sformatf("throughput: %0d jobs, %0d beats, %0d decisions, %0d stall cycles, job interval %0d..%0d",
                              jobs, beats, decisions, stall_cycles, min_interval, max_interval));
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni) begin
      if (s_axis_tvalid_i && !s_axis_tready_i) stall_cycles++;
      if (s_axis_tvalid_i && s_axis_tready_i) begin
        beats++;
        if (s_axis_tlast_i) begin
          if (jobs != 0) begin
            if (min_interval == 0 || int'(cycle - previous_last_beat) < min_interval)
              min_interval = int'(cycle - previous_last_beat);
            if (int'(cycle - previous_last_beat) > max_interval) max_interval = int'(cycle - previous_last_beat);
          end
          previous_last_beat = cycle;
          jobs++;
        end
      end
      if (m_axis_tvalid_i && m_axis_tready_i) decisions++;
    end
  end

endmodule
