module tb_sequencer
  import tb_pkg::*;
  import tb_env_pkg::*;
(
  input  logic clk_i,
  input  logic rst_ni,
  output logic m_axis_tready_o
);

  initial m_axis_tready_o = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      m_axis_tready_o <= 1'b0;
    end else begin
      case (tb_sequencer_state::mode)
        READY_ALWAYS: m_axis_tready_o <= 1'b1;
        READY_RANDOM: m_axis_tready_o <= (tb_pkg::rand_range(1, 100) <= tb_sequencer_state::ready_percent);
        default: m_axis_tready_o <= 1'b0;
      endcase
    end
  end

endmodule
