module imb_check_state
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic cn_state_clear_i,

    // layer read, combinational in stage 2
    input  logic         [ROW_W-1:0] cn_state_read_layer_s2_i,
    output layer_state_t             state_cn_read_word_s2_o,
    output logic                     state_cn_read_valid_s2_o,

    // layer write at the end of stage 3
    input logic                     cn_state_write_valid_s3_i,
    input logic         [ROW_W-1:0] cn_state_write_layer_s3_i,
    input layer_state_t             cn_state_write_word_s3_i
);

  layer_state_t [MB_MAX-1:0] state_q;
  logic         [MB_MAX-1:0] valid_q;
  logic         [MB_MAX-1:0] layer_write;

  // write decode
  always_comb begin
    for (int layer = 0; layer < MB_MAX; layer++) begin
      layer_write[layer] = cn_state_write_valid_s3_i
                           && (cn_state_write_layer_s3_i == ROW_W'(layer));
    end
  end

  // layer valid bits
  // A clear in the same cycle as a write wins, because the write can only belong to the job
  // that is ending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (cn_state_clear_i) begin
      valid_q <= '0;
    end else if (|layer_write) begin
      valid_q <= valid_q | layer_write;
    end
  end

  // state words
  for (genvar layer = 0; layer < MB_MAX; layer++) begin : g_layer
    always_ff @(posedge clk_i) begin
      if (layer_write[layer]) begin
        state_q[layer] <= cn_state_write_word_s3_i;
      end
    end
  end

  // read port, one-hot and-or mux
  always_comb begin
    state_cn_read_word_s2_o  = '0;
    state_cn_read_valid_s2_o = 1'b0;
    for (int layer = 0; layer < MB_MAX; layer++) begin
      if (cn_state_read_layer_s2_i == ROW_W'(layer)) begin
        state_cn_read_word_s2_o  = state_cn_read_word_s2_o | state_q[layer];
        state_cn_read_valid_s2_o = state_cn_read_valid_s2_o | valid_q[layer];
      end
    end
  end

endmodule
