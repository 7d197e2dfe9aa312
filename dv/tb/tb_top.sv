module tb_top;

  import imb_pkg::*;
  import tb_pkg::*;
  import tb_bus_pkg::*;
  import tb_env_pkg::*;
  import tb_tests_flow_pkg::tb_tests_flow;
  import tb_tests_control_pkg::tb_tests_control;
  import tb_tests_ports_pkg::tb_tests_ports;
  import tb_tests_timing_pkg::tb_tests_timing;
  import tb_tests_sliding_pkg::tb_tests_sliding;
  import tb_tests_osd_pkg::tb_tests_osd;
  import tb_tests_erasure_pkg::tb_tests_erasure;
  import tb_tests_erasure_more_pkg::tb_tests_erasure_more;
  import tb_tests_cover_pkg::tb_tests_cover;
  import tb_tests_gaps_pkg::tb_tests_gaps;
  import tb_tests_dem_pkg::tb_tests_dem;
  import tb_tests_dem_events_pkg::tb_tests_dem_events;

  logic clk = 1'b0;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXIS_DATA_W-1:0] s_axis_tdata;
  logic [TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tlast;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AXIS_DATA_W-1:0] m_axis_tdata;
  logic m_axis_tlast;

  always #5 clk = ~clk;

  // block reset and the ports that tests read
  tb_probe_if probe ();

  assign probe.irq = irq;
  assign probe.s_axis_tready = s_axis_tready;
  assign probe.m_axis_tvalid = m_axis_tvalid;

  always @(posedge clk) -> tb_clock::rise;

  always @(posedge clk) begin
    #1;
    tb_clock::cycle++;
    -> tb_clock::tick;
  end

  imb_top u_dut (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq),
    .s_axis_tvalid_i(s_axis_tvalid),
    .s_axis_tready_o(s_axis_tready),
    .s_axis_tdata_i (s_axis_tdata),
    .s_axis_tuser_i (s_axis_tuser),
    .s_axis_tlast_i (s_axis_tlast),
    .m_axis_tvalid_o(m_axis_tvalid),
    .m_axis_tready_i(m_axis_tready),
    .m_axis_tdata_o (m_axis_tdata),
    .m_axis_tlast_o (m_axis_tlast)
  );

  tb_apb_master u_apb (
    .clk_i    (clk),
    .rst_ni   (probe.rst_n),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  tb_aggregator u_aggregator (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .s_axis_tvalid_o(s_axis_tvalid),
    .s_axis_tready_i(s_axis_tready),
    .s_axis_tdata_o (s_axis_tdata),
    .s_axis_tuser_o (s_axis_tuser),
    .s_axis_tlast_o (s_axis_tlast)
  );

  tb_sequencer u_sequencer (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .m_axis_tready_o(m_axis_tready)
  );

  tb_scoreboard u_scoreboard (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .m_axis_tvalid_i(m_axis_tvalid),
    .m_axis_tready_i(m_axis_tready),
    .m_axis_tdata_i (m_axis_tdata),
    .m_axis_tlast_i (m_axis_tlast)
  );

  tb_latency_meter u_latency (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .s_axis_tvalid_i(s_axis_tvalid),
    .s_axis_tready_i(s_axis_tready),
    .s_axis_tlast_i (s_axis_tlast),
    .m_axis_tvalid_i(m_axis_tvalid),
    .m_axis_tready_i(m_axis_tready)
  );

  tb_throughput_meter u_throughput (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .s_axis_tvalid_i(s_axis_tvalid),
    .s_axis_tready_i(s_axis_tready),
    .s_axis_tlast_i (s_axis_tlast),
    .m_axis_tvalid_i(m_axis_tvalid),
    .m_axis_tready_i(m_axis_tready)
  );

  tb_port_sva u_port_sva (
    .clk_i          (clk),
    .rst_ni         (probe.rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .paddr_i        (paddr),
    .pready_i       (pready),
    .pslverr_i      (pslverr),
    .irq_i          (irq),
    .s_axis_tvalid_i(s_axis_tvalid),
    .s_axis_tready_i(s_axis_tready),
    .m_axis_tvalid_i(m_axis_tvalid),
    .m_axis_tready_i(m_axis_tready),
    .m_axis_tdata_i (m_axis_tdata),
    .m_axis_tlast_i (m_axis_tlast)
  );

  tb_watchdog u_watchdog (
    .clk_i(clk)
  );

  tb_vector_player u_player ();

  tb_stall_driver u_stalls ();

  tb_ports_monitor u_ports_monitor ();

  tb_timing_monitor u_timing_monitor ();

  tb_cover_monitor u_cover_monitor ();

  // the bus models drop their requests when a test asserts reset
  always @(tb_reset::asserted) begin
    u_apb.idle();
    u_aggregator.idle();
  end

  function automatic void dump_state();
    tb_info($sformatf("s_axis valid %b ready %b last %b user %h, m_axis valid %b ready %b",
                      s_axis_tvalid, s_axis_tready, s_axis_tlast, s_axis_tuser, m_axis_tvalid, m_axis_tready));
    tb_info($sformatf("apb sel %b enable %b ready %b addr %h", psel, penable, pready, paddr));
    tb_info($sformatf("%0d decisions pending, %0d received, %0d beats accepted", tb_expect::pending(),
                      tb_scoreboard_state::received.size(),
                      tb_aggregator_state::beats_accepted));
  endfunction

  initial begin
    string test;
    string vectors;
    int unsigned seed;
    int unsigned gaps;
    int unsigned ready_percent;
    longint unsigned watchdog;
    bit found;

    tb_probe::dut = probe;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("GAPS=%d", gaps)) gaps = 3;
    if (!$value$plusargs("BP=%d", ready_percent)) ready_percent = 70;
    if ($value$plusargs("WATCHDOG=%d", watchdog)) u_watchdog.limit = watchdog;
    rng_seed(seed);
    tb_info($sformatf("test %s, seed %0d", test, seed));

    // a falling edge after time zero, so that every flop sees the reset as an event
    #1;
    probe.rst_n = 1'b0;
    repeat (4) @(posedge clk);
    probe.rst_n <= 1'b1;
    tb_clock::reset_n = 1'b1;
    @(posedge clk);

    found = 1'b1;
    if (test == "replay") begin
      if (!$value$plusargs("VECTORS=%s", vectors)) begin
        tb_error("replay: no +VECTORS file given");
      end else begin
        tb_stream::gap_max = gaps;
        tb_sequencer_state::ready_percent = ready_percent;
        tb_sequencer_state::mode = (ready_percent >= 100) ? READY_ALWAYS : READY_RANDOM;
        u_player.play(vectors);
      end
    end else begin
      tb_tests_flow::run(test, found);
      if (!found) tb_tests_control::run(test, found);
      if (!found) tb_tests_ports::run(test, found);
      if (!found) tb_tests_timing::run(test, found);
      if (!found) tb_tests_sliding::run(test, found);
      if (!found) tb_tests_osd::run(test, found);
      if (!found) tb_tests_erasure::run(test, found);
      if (!found) tb_tests_erasure_more::run(test, found);
      if (!found) tb_tests_cover::run(test, found);
      if (!found) tb_tests_gaps::run(test, found);
      if (!found) tb_tests_dem::run(test, found);
      if (!found) tb_tests_dem_events::run(test, found);
      if (!found) tb_error($sformatf("unknown test %s", test));
    end

    // nothing may follow the last expected decision
    tb_sequencer_state::mode = READY_ALWAYS;
    repeat (300) @(posedge clk);
    if (tb_expect::pending() != 0)
      tb_error($sformatf("%0d expected decisions never arrived", tb_expect::pending()));
    tb_info($sformatf("%0d decisions matched, %0d mismatched, %0d timeouts, %0d frame errors",
                      tb_scoreboard_state::matched, tb_scoreboard_state::mismatched,
                      tb_scoreboard_state::timeouts, tb_scoreboard_state::frame_errors));
    if (error_count == 0) begin
      $display("TEST PASSED: %s", test);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test, error_count);
      $fatal(1, "test failed");
    end
  end

endmodule
