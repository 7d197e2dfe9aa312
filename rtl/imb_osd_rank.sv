module imb_osd_rank
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input osd_cand_t [      K_MAX-1:0] select_rank_records_i,
    input logic      [OSD_COUNT_W-1:0] select_rank_count_i,
    input logic                        select_rank_start_i,
    input logic                        select_rank_issue_i,
    input logic      [    OSD_K_W-3:0] select_rank_group_i,
    input logic                        select_rank_clear_i,

    output osd_group_t rank_select_group_o
);

  localparam int unsigned PLACE_W = OSD_K_W + 1;

  function automatic logic [OSD_POS_W:0] record_total(input logic [K_MAX-1:0] bits);
    logic [K_MAX-1:0][OSD_POS_W:0] level;
    for (int record = 0; record < K_MAX; record++) begin
      level[record] = (OSD_POS_W + 1)'(bits[record]);
    end
    for (int width = K_MAX; width > 1; width = (width + 1) / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
      if (width % 2 == 1) begin
        level[width/2] = level[width-1];
      end
    end
    return level[0];
  endfunction

  logic       [K_MAX-1:0]                record_valid;
  logic       [K_MAX-1:0][OSD_POS_W-1:0] place_q;
  logic       [K_MAX-1:0][OSD_POS_W-1:0] place_next;
  osd_group_t                            group_q;
  osd_group_t                            group_next;

  always_comb begin
    for (int slot = 0; slot < K_MAX; slot++) begin
      record_valid[slot] = (OSD_COUNT_W'(slot) < select_rank_count_i);
    end
  end

  // a list position counts the smaller keys and the equal keys placed earlier in the buffer
  always_comb begin
    for (int slot = 0; slot < K_MAX; slot++) begin
      logic [K_MAX-1:0] ahead;
      for (int other = 0; other < K_MAX; other++) begin
        if (other < slot) begin
          ahead[other] = (select_rank_records_i[other].key <= select_rank_records_i[slot].key);
        end else if (other > slot) begin
          ahead[other] = record_valid[other] && (select_rank_records_i[other].key < select_rank_records_i[slot].key);
        end else begin
          ahead[other] = 1'b0;
        end
      end
      place_next[slot] = OSD_POS_W'(record_total(ahead));
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_rank_start_i) begin
      place_q <= place_next;
    end
  end

  // candidate groups, one a cycle
  always_comb begin
    group_next = '0;
    group_next.valid = 1'b1;
    for (int position = 0; position < OSD_GROUP; position++) begin
      logic [PLACE_W-1:0] place;
      place = PLACE_W'(select_rank_group_i) * PLACE_W'(OSD_GROUP) + PLACE_W'(position);
      group_next.cand_valid[position] = (place < PLACE_W'(select_rank_count_i));
      for (int slot = 0; slot < K_MAX; slot++) begin
        if (record_valid[slot] && (PLACE_W'(place_q[slot]) == place)) begin
          group_next.cand[position] = group_next.cand[position] | select_rank_records_i[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else if (select_rank_clear_i) begin
      group_q <= '0;
    end else if (select_rank_issue_i) begin
      group_q <= group_next;
    end else begin
      group_q <= '0;
    end
  end

  assign rank_select_group_o = group_q;

endmodule
