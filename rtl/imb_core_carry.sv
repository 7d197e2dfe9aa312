module imb_core_carry
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // bank fields, registered with the descriptor
    input  logic                               core_carry_load_i,
    input  row_slots_t [MB_MAX-1:0]            core_carry_rows_i,
    input  logic       [  MB_W-1:0]            core_carry_commit_rounds_i,
    input  logic       [  MB_W-1:0]            core_carry_beats_per_round_i,
    input  logic       [NB_MAX-1:0]            core_carry_commit_mask_i,
    output logic       [MB_MAX-1:0]            carry_sched_skip_o,
    output logic       [MB_MAX-1:0][SLOTS-1:0] carry_sched_valid_o,

    // carry sweep, stage 2
    input logic                         core_carry_start_i,
    input logic                         core_carry_window_i,
    input logic                         core_carry_valid_s2_i,
    input logic                         core_carry_last_s2_i,
    input logic             [ROW_W-1:0] core_carry_row_s2_i,
    input lane_mask_t                   core_carry_lane_valid_i,
    input lane_mask_t                   conv_carry_parity_s2_i,
    input window_syndrome_t             osd_carry_patch_i,

    // carry write, stage 3
    output carry_write_t carry_ingest_write_o,
    output logic         carry_core_release_o,
    output logic         carry_core_pending_o
);

  localparam int unsigned RETAIN_W = 2 * MB_W;
  localparam int unsigned COLS = 1 << COL_W;

  logic         [RETAIN_W-1:0]            retain_first;
  logic         [    COLS-1:0]            commit_mask;
  logic         [  MB_MAX-1:0]            skip_d;
  logic         [  MB_MAX-1:0][SLOTS-1:0] valid_d;
  logic         [  MB_MAX-1:0]            skip_q;
  logic         [  MB_MAX-1:0][SLOTS-1:0] valid_q;

  logic         [   ROW_W-1:0]            row_q;
  carry_write_t                           write_q;
  logic                                   release_q;
  logic                                   pending_q;
  lane_mask_t                             patch_row_s2;

  // rows below C x BPR are committed and not carried
  assign retain_first = RETAIN_W'(core_carry_commit_rounds_i) * RETAIN_W'(core_carry_beats_per_round_i);

  // slot valid bits of the committed block-columns
  assign commit_mask = COLS'(core_carry_commit_mask_i);

  always_comb begin
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      skip_d[r] = (RETAIN_W'(r) < retain_first);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        valid_d[r][slot] = core_carry_rows_i[r][slot].valid && commit_mask[core_carry_rows_i[r][slot].col];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q  <= '0;
      valid_q <= '0;
    end else if (core_carry_load_i) begin
      skip_q  <= skip_d;
      valid_q <= valid_d;
    end
  end

  assign carry_sched_skip_o  = skip_q;
  assign carry_sched_valid_o = valid_q;

  // target row in the next window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else if (core_carry_start_i) begin
      row_q <= '0;
    end else if (core_carry_valid_s2_i) begin
      row_q <= row_q + 1'b1;
    end
  end

  // patch of a solved window, indexed by the source row
  always_comb begin
    patch_row_s2 = '0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      if (core_carry_row_s2_i == ROW_W'(r)) begin
        patch_row_s2 = osd_carry_patch_i[r];
      end
    end
  end

  // carry row, lanes at and above z cleared
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q.valid <= core_carry_valid_s2_i;
      if (core_carry_valid_s2_i) begin
        write_q.window <= !core_carry_window_i;
        write_q.row <= row_q;
        write_q.data <= (conv_carry_parity_s2_i ^ patch_row_s2) & core_carry_lane_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= core_carry_valid_s2_i && core_carry_last_s2_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (core_carry_start_i) begin
      pending_q <= 1'b1;
    end else if (core_carry_valid_s2_i && core_carry_last_s2_i) begin
      pending_q <= 1'b0;
    end
  end

  assign carry_ingest_write_o = write_q;
  assign carry_core_release_o = release_q;
  assign carry_core_pending_o = pending_q;

endmodule
