module tb_apb_master
  import imb_pkg::*;
  import tb_bus_pkg::*;
  import tb_env_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  output logic                    psel_o,
  output logic                    penable_o,
  output logic                    pwrite_o,
  output logic [APB_ADDR_W-1:0]   paddr_o,
  output logic [APB_DATA_W-1:0]   pwdata_o,
  output logic [APB_DATA_W/8-1:0] pstrb_o,
  output logic [2:0]              pprot_o,
  input  logic [APB_DATA_W-1:0]   prdata_i,
  input  logic                    pready_i,
  input  logic                    pslverr_i
);

  localparam int unsigned READY_LIMIT = 4000;

  typedef enum int {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS,
    PHASE_DONE
  } phase_e;

  int unsigned current_id = 0;
  int unsigned waited = 0;
  phase_e phase = PHASE_IDLE;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // drop every request and free the bus, for a reset
  function automatic void idle();
    tb_apb::flush();
    psel_o = 1'b0;
    penable_o = 1'b0;
    phase = PHASE_IDLE;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && phase == PHASE_ACCESS) begin
      if (pready_i) begin
        tb_apb::result_rdata[current_id] = prdata_i;
        tb_apb::result_error[current_id] = pslverr_i;
        tb_apb::complete_count = current_id + 1;
        tb_apb_state::wait_cycles += waited;
        if (waited > tb_apb_state::max_wait) tb_apb_state::max_wait = waited;
        phase = PHASE_DONE;
      end else begin
        waited++;
        if (waited == READY_LIMIT)
          tb_pkg::tb_error($sformatf("apb: PREADY low for %0d cycles at %h", waited, paddr_o));
      end
    end
  end

  // the bus is driven at the falling edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (phase != PHASE_IDLE || tb_apb::pending() != 0) idle();
    end else if (phase == PHASE_SETUP) begin
      penable_o = 1'b1;
      phase = PHASE_ACCESS;
    end else if (phase == PHASE_ACCESS) begin
      penable_o = 1'b1;
    end else if (tb_apb::pending() != 0) begin
      psel_o = 1'b1;
      penable_o = 1'b0;
      pwrite_o = tb_apb::request_write[0];
      paddr_o = tb_apb::request_addr[0];
      pwdata_o = tb_apb::request_write[0] ? tb_apb::request_wdata[0] : tb_pkg::rand32();
      pstrb_o = tb_apb::request_write[0] ? tb_apb::request_strb[0] : 4'h0;
      pprot_o = 3'(tb_pkg::rand32());
      current_id = tb_apb::request_id[0];
      waited = 0;
      phase = PHASE_SETUP;
      void'(tb_apb::request_write.pop_front());
      void'(tb_apb::request_addr.pop_front());
      void'(tb_apb::request_wdata.pop_front());
      void'(tb_apb::request_strb.pop_front());
      void'(tb_apb::request_id.pop_front());
    end else begin
      psel_o = 1'b0;
      penable_o = 1'b0;
      phase = PHASE_IDLE;
    end
  end

endmodule
