module imb_ram_1p #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef IMB_SRAM_MACROS
  localparam int unsigned MACRO_WORDS = 64;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096) && (DEPTH <= MACRO_WORDS)
                             && (WIDTH % MACRO_BITS == 0);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef IMB_SRAM_MACROS
    logic [MACRO_COLS-1:0][MACRO_BITS-1:0] macro_rdata;
    logic [5:0] macro_addr;

    assign macro_addr = 6'(addr_i);

    for (genvar col = 0; col < MACRO_COLS; col++) begin : g_col
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (macro_addr),
          .A_DIN      (wdata_i[col*MACRO_BITS+:MACRO_BITS]),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rdata[col]),
          .A_BM       (wmask_i[col*MACRO_BITS+:MACRO_BITS]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(6'd0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end

    assign rdata_o = macro_rdata;
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    // read data holds until the next read
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
