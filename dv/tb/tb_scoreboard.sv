module tb_scoreboard
  import imb_pkg::*;
  import tb_bus_pkg::*;
  import tb_env_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   m_axis_tvalid_i,
  input  logic                   m_axis_tready_i,
  input  logic [AXIS_DATA_W-1:0] m_axis_tdata_i,
  input  logic                   m_axis_tlast_i
);

  longint unsigned cycle = 0;

  always @(posedge clk_i) cycle <= cycle + 1;

  // rules every decision beat obeys whatever the job
  function automatic void check_rules(input logic [63:0] data);
    decision_beat_t beat;
    beat = data;
    if (beat.reserved != '0) tb_pkg::tb_error($sformatf("decision: reserved bits set: %h", data));
    if (beat.status == 2'd3) tb_pkg::tb_error($sformatf("decision: status 3: %h", data));
    if (beat.iterations > ITER_CAP_MAX) tb_pkg::tb_error($sformatf("decision: iterations %0d", beat.iterations));
    if (beat.status != STATUS_DECODED) begin
      if (beat.accept || beat.converged || beat.osd || beat.erased || beat.iterations != 0 || beat.confidence != 0
          || beat.correction != 0)
        tb_pkg::tb_error($sformatf("decision: undecoded job with decoder fields: %s", tb_pkg::beat_text(data)));
    end
    if (beat.accept && !(beat.status == STATUS_DECODED && (beat.converged || beat.osd)))
      tb_pkg::tb_error($sformatf("decision: accepted without convergence or OSD: %s", tb_pkg::beat_text(data)));
    if (beat.converged && beat.osd)
      tb_pkg::tb_error($sformatf("decision: converged and OSD both set: %s", tb_pkg::beat_text(data)));
    if (beat.osd && beat.iterations == 0)
      tb_pkg::tb_error($sformatf("decision: OSD bit at iteration zero: %s", tb_pkg::beat_text(data)));
    if (beat.erased && beat.iterations == 0)
      tb_pkg::tb_error($sformatf("decision: erased frame decided at iteration zero: %s", tb_pkg::beat_text(data)));
    if (beat.status == STATUS_DECODED && beat.iterations == 0) begin
      if (!beat.converged || beat.confidence != CONF_FULL || beat.correction != 0)
        tb_pkg::tb_error($sformatf("decision: iteration-zero fields: %s", tb_pkg::beat_text(data)));
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && m_axis_tvalid_i && m_axis_tready_i) begin
      tb_scoreboard_state::received.push_back(m_axis_tdata_i);
      tb_scoreboard_state::received_cycle.push_back(cycle);
      check_rules(m_axis_tdata_i);
      if (!m_axis_tlast_i) tb_pkg::tb_error("decision: TLAST low");
      if (m_axis_tdata_i[11:10] == STATUS_TIMEOUT) tb_scoreboard_state::timeouts++;
      if (m_axis_tdata_i[11:10] == STATUS_FRAME_ERROR) tb_scoreboard_state::frame_errors++;
      if (tb_expect::pending() == 0) begin
        tb_pkg::tb_error($sformatf("decision: unexpected beat %s", tb_pkg::beat_text(m_axis_tdata_i)));
        tb_scoreboard_state::mismatched++;
      end else begin
        if (((m_axis_tdata_i ^ tb_expect::expected_data[0]) & tb_expect::expected_mask[0]) == 0) begin
          tb_scoreboard_state::matched++;
        end else if (tb_expect::has_other[0]
                     && (((m_axis_tdata_i ^ tb_expect::other_data[0]) & tb_expect::other_mask[0]) == 0)) begin
          tb_scoreboard_state::matched++;
        end else begin
          tb_scoreboard_state::mismatched++;
          tb_pkg::tb_error($sformatf("decision mismatch\n  seen     %h %s\n  expected %h %s mask %h",
                                     m_axis_tdata_i, tb_pkg::beat_text(m_axis_tdata_i),
                                     tb_expect::expected_data[0], tb_pkg::beat_text(tb_expect::expected_data[0]),
                                     tb_expect::expected_mask[0]));
        end
        tb_expect::pop();
      end
    end
  end

endmodule
