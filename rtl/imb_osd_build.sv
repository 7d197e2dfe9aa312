module imb_osd_build
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job fields and the slot table, registered at the start
    input logic                    osd_build_start_i,
    input logic                    core_build_bank_i,
    input logic       [  MB_W-1:0] core_build_mb_i,
    input logic       [   Z_W-1:0] core_build_z_i,
    input logic       [NB_MAX-1:0] core_build_col_mask_i,
    input lane_mask_t              core_build_dem_mask_i,
    input row_slots_t [MB_MAX-1:0] core_build_rows_i,

    // column views of both banks
    input bank_view_array_t store_build_view_i,

    // candidate groups from selection, loaded one cycle later
    input osd_group_t select_build_group_i,

    // load of group g into the elimination, then the patch pass over the records
    input  logic        [OSD_GROUPS-1:0] osd_build_load_i,
    input  logic        [OSD_GROUPS-1:0] osd_build_fetch_i,
    input  logic        [OSD_GROUPS-1:0] osd_build_patch_i,
    output logic        [OSD_GROUPS-1:0] build_elim_load_o,
    output osd_column_t [ OSD_GROUP-1:0] build_elim_column_o,

    // records in list order
    output osd_record_t      [K_MAX-1:0] build_sweep_record_o,
    input  logic             [K_MAX-1:0] sweep_build_winner_i,
    output window_syndrome_t             build_osd_patch_o
);

  localparam int unsigned COLS = 1 << COL_W;
  localparam int unsigned LANE_SUM_W = Z_W + 1;

  typedef struct packed {
    logic valid;
    osd_cand_t cand;
  } record_t;

  // job fields
  row_slots_t       [   MB_MAX-1:0] rows_q;
  logic             [   MB_MAX-1:0] row_active_q;
  logic             [      Z_W-1:0] z_q;
  logic             [     COLS-1:0] col_mask_q;
  logic                             bank_q;
  lane_mask_t                       dem_mask_q;
  bank_view_t                       view;

  // selection group, then the records
  logic             [OSD_GROUP-1:0] cand_valid_s1_q;
  osd_cand_t        [OSD_GROUP-1:0] cand_s1_q;
  logic             [    K_MAX-1:0] record_valid_q;
  osd_cand_t        [    K_MAX-1:0] record_q;

  // patch group fetched from the records
  logic                             fetch;
  logic             [OSD_GROUP-1:0] fetch_held;
  logic             [OSD_GROUP-1:0] fetch_valid;
  osd_cand_t        [OSD_GROUP-1:0] fetch_cand;

  // column builders
  logic                             patch_pass;
  logic             [OSD_GROUP-1:0] patch_winner;
  record_t          [OSD_GROUP-1:0] source;
  logic             [OSD_GROUP-1:0] source_dem;
  window_syndrome_t [OSD_GROUP-1:0] column;
  window_syndrome_t                 patch_sum;
  window_syndrome_t                 patch_q;

  always_ff @(posedge clk_i) begin
    if (osd_build_start_i) begin
      for (int unsigned row = 0; row < MB_MAX; row++) begin
        row_active_q[row] <= (MB_W'(row) < core_build_mb_i);
      end
      rows_q <= core_build_rows_i;
      z_q <= core_build_z_i;
      col_mask_q <= COLS'(core_build_col_mask_i);
      bank_q <= core_build_bank_i;
      dem_mask_q <= core_build_dem_mask_i;
    end
  end

  assign view  = store_build_view_i[bank_q];

  // The patch pass fetches its next group of records into the group register a cycle
  // early, so the column builders always start from a register. A fetched position is valid
  // when it holds a record of a committed column, and the winner is applied in the patch cycle.
  assign fetch = (osd_build_fetch_i != '0);

  always_comb begin
    fetch_held = '0;
    fetch_cand = '0;
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
        if (osd_build_fetch_i[group] && (group * OSD_GROUP + offset < K_MAX)) begin
          fetch_cand[offset] = fetch_cand[offset] | record_q[group*OSD_GROUP+offset];
          fetch_held[offset] = fetch_held[offset] | record_valid_q[group*OSD_GROUP+offset];
        end
      end
    end
  end

  // the commit masks are applied after the group mux, once per offset
  always_comb begin
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      if (fetch_cand[offset].col == COL_W'(DEM_COL)) begin
        fetch_valid[offset] = fetch_held[offset] && dem_mask_q[fetch_cand[offset].lane];
      end else begin
        fetch_valid[offset] = fetch_held[offset] && col_mask_q[fetch_cand[offset].col];
      end
    end
  end

  // group register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_s1_q <= '0;
    end else if (select_build_group_i.valid) begin
      cand_valid_s1_q <= select_build_group_i.cand_valid;
    end else if (fetch) begin
      cand_valid_s1_q <= fetch_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_build_group_i.valid) begin
      cand_s1_q <= select_build_group_i.cand;
    end else if (fetch) begin
      cand_s1_q <= fetch_cand;
    end
  end

  // records, whose data is never used at an empty position because no solution selects it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
    end else if (osd_build_start_i) begin
      record_valid_q <= '0;
    end else begin
      for (int unsigned position = 0; position < K_MAX; position++) begin
        if (osd_build_load_i[position/OSD_GROUP]) begin
          record_valid_q[position] <= cand_valid_s1_q[position%OSD_GROUP];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned position = 0; position < K_MAX; position++) begin
      if (osd_build_load_i[position/OSD_GROUP]) begin
        record_q[position] <= cand_s1_q[position%OSD_GROUP];
      end
    end
  end

  always_comb begin
    for (int unsigned position = 0; position < K_MAX; position++) begin
      build_sweep_record_o[position].key = record_q[position].key;
      build_sweep_record_o[position].logical = record_q[position].logical;
    end
  end

  // the patch pass takes the winner's committed candidates
  assign patch_pass = (osd_build_patch_i != '0);

  always_comb begin
    patch_winner = '0;
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      for (int unsigned group = 0; group < OSD_GROUPS; group++) begin
        if (osd_build_patch_i[group] && (group * OSD_GROUP + offset < K_MAX)) begin
          patch_winner[offset] = patch_winner[offset] | sweep_build_winner_i[group*OSD_GROUP+offset];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      source[offset].cand  = cand_s1_q[offset];
      source[offset].valid = cand_valid_s1_q[offset] && (!patch_pass || patch_winner[offset]);
      source_dem[offset]   = (cand_s1_q[offset].col == COL_W'(DEM_COL));
    end
  end

  // Check (b, (i - s) mod Z) for every connected block-row b, or for a DEM candidate the checks
  // of its view entry. A DEM column has at most two checks in a block-row, one per permutation
  // slot, so the first takes the circulant decoder and the last a second one.
  always_comb begin
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      dem_column_view_t edges;
      edges = view[source[offset].cand.lane];
      for (int unsigned row = 0; row < MB_MAX; row++) begin
        logic connect;
        logic [SHIFT_W-1:0] shift;
        logic [LANE_SUM_W-1:0] check_lane;
        logic dem_connect;
        logic [LANE_W-1:0] dem_first;
        logic [LANE_W-1:0] dem_last;
        logic first_connect;
        logic [LANE_SUM_W-1:0] first_lane;
        connect = 1'b0;
        shift   = '0;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (rows_q[row][slot].valid && (rows_q[row][slot].col == source[offset].cand.col)) begin
            connect = 1'b1;
            shift   = shift | rows_q[row][slot].shift;
          end
        end
        if (source[offset].cand.lane >= shift) begin
          check_lane = LANE_SUM_W'(source[offset].cand.lane) - LANE_SUM_W'(shift);
        end else begin
          check_lane = LANE_SUM_W'(source[offset].cand.lane) + LANE_SUM_W'(z_q) - LANE_SUM_W'(shift);
        end

        // view edges in this block-row
        dem_connect = 1'b0;
        dem_first = '0;
        dem_last = '0;
        for (int edge_index = COL_WEIGHT_MAX - 1; edge_index >= 0; edge_index--) begin
          if (edges[edge_index].valid && (edges[edge_index].row == ROW_W'(row))) begin
            dem_first = edges[edge_index].lane;
          end
        end
        for (int edge_index = 0; edge_index < COL_WEIGHT_MAX; edge_index++) begin
          if (edges[edge_index].valid && (edges[edge_index].row == ROW_W'(row))) begin
            dem_connect = 1'b1;
            dem_last = edges[edge_index].lane;
          end
        end

        first_connect = source_dem[offset] ? dem_connect : connect;
        first_lane = source_dem[offset] ? LANE_SUM_W'(dem_first) : check_lane;
        for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
          column[offset][row][lane] = source[offset].valid && row_active_q[row]
              && ((first_connect && (first_lane == LANE_SUM_W'(lane)))
                  || (source_dem[offset] && dem_connect && (dem_last == LANE_W'(lane))));
        end
      end
    end
  end

  assign build_elim_load_o = osd_build_load_i;

  always_comb begin
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      build_elim_column_o[offset].valid  = source[offset].valid;
      build_elim_column_o[offset].column = column[offset];
    end
  end

  // patch accumulation
  always_comb begin
    patch_sum = patch_q;
    for (int unsigned offset = 0; offset < OSD_GROUP; offset++) begin
      patch_sum = patch_sum ^ column[offset];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patch_q <= '0;
    end else if (osd_build_start_i) begin
      patch_q <= '0;
    end else if (patch_pass) begin
      patch_q <= patch_sum;
    end
  end

  assign build_osd_patch_o = patch_q;

endmodule
