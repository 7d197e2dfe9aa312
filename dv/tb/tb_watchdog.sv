module tb_watchdog (
  input logic clk_i
);

  longint unsigned cycle = 0;
  longint unsigned limit = 1000000;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle == limit) begin
      tb_pkg::tb_error($sformatf("watchdog: test still running after %0d cycles", limit));
      tb_top.dump_state();
      $display("TEST FAILED: %0d errors", tb_pkg::error_count);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
