module tb_sequencer
  import tb_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic m_axis_tready_o
);

  ready_mode_e mode = READY_ALWAYS;
  int unsigned ready_percent = 50;

  initial m_axis_tready_o = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axis_tready_o <= 1'b0;
    end else begin
      case (mode)
        READY_ALWAYS: m_axis_tready_o <= 1'b1;
        READY_RANDOM: m_axis_tready_o <= (tb_pkg::rand_range(1, 100) <= ready_percent);
        default: m_axis_tready_o <= 1'b0;
      endcase
    end
  end

endmodule
