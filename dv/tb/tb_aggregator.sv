module tb_aggregator
  import imb_pkg::*;
  import tb_bus_pkg::*;
  import tb_env_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output logic                   s_axis_tvalid_o,
  input  logic                   s_axis_tready_i,
  output logic [AXIS_DATA_W-1:0] s_axis_tdata_o,
  output logic [TUSER_W-1:0]     s_axis_tuser_o,
  output logic                   s_axis_tlast_o
);

  int unsigned beat_stall = 0;
  int unsigned presented_id = 0;

  initial begin
    s_axis_tvalid_o = 1'b0;
    s_axis_tdata_o = '0;
    s_axis_tuser_o = '0;
    s_axis_tlast_o = 1'b0;
  end

  // drop every queued beat, for a reset
  function automatic void idle();
    tb_stream::flush();
    s_axis_tvalid_o = 1'b0;
  endfunction

  function automatic bit head_presented();
    return tb_stream::queue_id.size() != 0 && tb_stream::queue_id[0] == presented_id;
  endfunction

  always @(posedge clk_i) begin
    tb_aggregator_state::cycle <= tb_aggregator_state::cycle + 1;
    if (rst_ni && s_axis_tvalid_o) begin
      if (s_axis_tready_i) begin
        tb_aggregator_state::beats_accepted++;
        tb_stream::accepted_count = presented_id + 1;
        if (beat_stall > tb_aggregator_state::max_beat_stall)
          tb_aggregator_state::max_beat_stall = beat_stall;
        beat_stall = 0;
        if (head_presented()) begin
          void'(tb_stream::queue_data.pop_front());
          void'(tb_stream::queue_user.pop_front());
          void'(tb_stream::queue_last.pop_front());
          void'(tb_stream::queue_gap.pop_front());
          void'(tb_stream::queue_id.pop_front());
        end
      end else begin
        tb_aggregator_state::stall_cycles++;
        beat_stall++;
      end
    end
  end

  // the stream is driven at the falling edge, so that a beat can be queued at any time of a cycle
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (tb_stream::queue_id.size() != 0 || s_axis_tvalid_o) idle();
    end else if (s_axis_tvalid_o && head_presented()) begin
      s_axis_tvalid_o = 1'b1;
    end else if (tb_stream::queue_id.size() == 0) begin
      s_axis_tvalid_o = 1'b0;
    end else if (tb_stream::queue_gap[0] != 0) begin
      tb_stream::queue_gap[0]--;
      s_axis_tvalid_o = 1'b0;
    end else begin
      s_axis_tvalid_o = 1'b1;
      s_axis_tdata_o = tb_stream::queue_data[0];
      s_axis_tuser_o = tb_stream::queue_user[0];
      s_axis_tlast_o = tb_stream::queue_last[0];
      presented_id = tb_stream::queue_id[0];
    end
  end

endmodule
