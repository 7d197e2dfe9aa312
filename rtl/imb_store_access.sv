module imb_store_access
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration access
    input  cfg_req_t regfile_store_cfg_req_i,
    output cfg_rsp_t store_regfile_cfg_rsp_o,

    // flop fields
    output logic       [APB_ADDR_W-1:0] access_fields_addr_o,
    input  logic                        fields_access_flop_i,
    input  logic       [APB_DATA_W-1:0] fields_access_rdata_i,
    output cfg_write_t                  access_fields_write_o,

    // commit state
    input logic banks_access_busy_i,
    input logic banks_access_shadow_bank_i,

    // table rows
    output llr_access_t                         access_llr_req_o,
    input  logic                                llr_access_grant_i,
    input  logic            [    LLR_ROW_W-1:0] llr_access_rdata_i,
    output support_access_t                     access_support_req_o,
    input  logic                                support_access_grant_i,
    input  logic            [SUPPORT_ROW_W-1:0] support_access_rdata_i,

    // a DEM word has been written since reset
    output logic access_tables_dem_written_o
);

  localparam int unsigned LLR_LANES_PER_WORD = APB_DATA_W / LLR_W;
  localparam int unsigned LLR_WORDS = (Z_MAX + LLR_LANES_PER_WORD - 1) / LLR_LANES_PER_WORD;
  localparam int unsigned SUPPORT_HALVES = (Z_MAX + APB_DATA_W - 1) / APB_DATA_W;
  localparam int unsigned TABLE_COL_W = 6;
  localparam int unsigned LLR_WORD_W = 4;
  localparam int unsigned LOGICAL_W = 4;
  localparam logic [TABLE_COL_W-1:0] LLR_DEM_COL =
      TABLE_COL_W'((REG_CFG_LLR_DEM - REG_CFG_LLR_BASE) >> 6);
  localparam logic [TABLE_COL_W-1:0] SUPPORT_DEM_COL =
      TABLE_COL_W'((REG_CFG_SUPPORT_DEM - REG_CFG_SUPPORT_BASE) >> 7);

  // register decode
  cfg_req_t                     req;
  logic     [   APB_ADDR_W-1:0] req_addr;
  logic     [  TABLE_COL_W-1:0] llr_col;
  logic     [   LLR_WORD_W-1:0] llr_word;
  logic     [  TABLE_COL_W-1:0] support_col;
  logic     [    LOGICAL_W-1:0] support_logical;
  logic                         support_half;
  logic                         is_llr;
  logic                         is_llr_dem;
  logic                         is_support;
  logic                         is_support_dem;
  logic     [  TABLE_ROW_W-1:0] llr_row;
  logic     [  TABLE_ROW_W-1:0] support_row;
  logic                         dem_write_granted;
  logic                         dem_written_q;
  logic                         is_table;
  logic                         is_mapped;
  logic                         is_aligned;
  logic                         write_refused;
  logic                         flop_write;
  logic                         flop_write_q;
  logic     [   APB_ADDR_W-1:0] write_addr_q;
  logic     [   APB_DATA_W-1:0] write_data_q;
  logic     [ APB_DATA_W/8-1:0] write_strb_q;
  logic     [   APB_DATA_W-1:0] table_word;
  logic                         immediate_done;

  // tables
  logic                         table_access;
  logic                         table_done_q;
  logic     [ TABLE_ADDR_W-1:0] llr_access_addr;
  logic     [ TABLE_ADDR_W-1:0] support_access_addr;
  logic     [    LLR_ROW_W-1:0] llr_access_wdata;
  logic     [    LLR_ROW_W-1:0] llr_access_wmask;
  logic     [SUPPORT_ROW_W-1:0] support_access_wdata;
  logic     [SUPPORT_ROW_W-1:0] support_access_wmask;
  logic     [        Z_MAX-1:0] support_lanes;

  // address fields
  assign req = regfile_store_cfg_req_i;
  assign req_addr = {req.addr[APB_ADDR_W-1:2], 2'b00};
  assign llr_col = req_addr[11:6];
  assign llr_word = req_addr[5:2];
  assign support_col = req_addr[12:7];
  assign support_logical = req_addr[6:3];
  assign support_half = req_addr[2];

  // The DEM words sit at block-column 32 of the address map and in table row DEM_COL.
  assign is_llr_dem = (llr_col == LLR_DEM_COL);
  assign is_llr = (req_addr[APB_ADDR_W-1:12] == REG_CFG_LLR_BASE[APB_ADDR_W-1:12])
                  && ((int'(llr_col) < int'(NB_MAX)) || is_llr_dem)
                  && (int'(llr_word) < int'(LLR_WORDS));
  assign is_support_dem = (support_col == SUPPORT_DEM_COL);
  assign is_support = (req_addr[APB_ADDR_W-1:13] == REG_CFG_SUPPORT_BASE[APB_ADDR_W-1:13])
                      && ((int'(support_col) < int'(NB_MAX)) || is_support_dem)
                      && (int'(support_half) < int'(SUPPORT_HALVES));
  assign llr_row = is_llr_dem ? TABLE_ROW_W'(DEM_COL) : TABLE_ROW_W'(llr_col);
  assign support_row = is_support_dem ? TABLE_ROW_W'(DEM_COL) : TABLE_ROW_W'(support_col);
  assign is_table = is_llr || is_support;
  assign is_mapped = (req.addr[1:0] == 2'b00) && (fields_access_flop_i || is_table);

  // Every configuration write while a commit is busy is refused, even one that would be ignored.
  assign write_refused = req.write && banks_access_busy_i;

  // flop-field decode
  assign access_fields_addr_o = req_addr;

  // A flop-field write is answered in its request cycle and lands in the shadow
  // bank one cycle later, which keeps the APB inputs off the bank write enables.
  // The next APB transfer and a commit pulse both come later, so they see it.
  assign flop_write = req.valid && is_mapped && fields_access_flop_i && req.write
                      && !banks_access_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flop_write_q <= 1'b0;
    end else begin
      flop_write_q <= flop_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      write_data_q <= '0;
      write_strb_q <= '0;
    end else if (flop_write) begin
      write_addr_q <= req_addr;
      write_data_q <= req.wdata;
      write_strb_q <= req.strb;
    end
  end

  assign access_fields_write_o.valid = flop_write_q;
  assign access_fields_write_o.addr  = write_addr_q;
  assign access_fields_write_o.data  = write_data_q;
  assign access_fields_write_o.strb  = write_strb_q;

  // table access words
  always_comb begin
    for (int lane = 0; lane < Z_MAX; lane++) begin
      llr_access_wdata[LLR_W*lane+:LLR_W] = req.wdata[LLR_W*(lane%LLR_LANES_PER_WORD)+:LLR_W];
      llr_access_wmask[LLR_W*lane+:LLR_W] =
          {LLR_W{(int'(llr_word) == lane / LLR_LANES_PER_WORD)
                 && req.strb[lane%LLR_LANES_PER_WORD]}};
    end
  end

  always_comb begin
    for (int logical = 0; logical < LOGICALS; logical++) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        support_access_wdata[logical*Z_MAX+lane] = req.wdata[lane%APB_DATA_W];
        support_access_wmask[logical*Z_MAX+lane] = (int'(support_logical) == logical)
            && (int'(support_half) == lane / APB_DATA_W) && req.strb[(lane%APB_DATA_W)/8];
      end
    end
  end

  assign llr_access_addr = {banks_access_shadow_bank_i, llr_row};
  assign support_access_addr = {banks_access_shadow_bank_i, support_row};
  assign table_access = req.valid && is_mapped && is_table && !write_refused && !table_done_q;

  assign access_llr_req_o.valid = table_access && is_llr;
  assign access_llr_req_o.write = req.write;
  assign access_llr_req_o.addr = llr_access_addr;
  assign access_llr_req_o.wdata = llr_access_wdata;
  assign access_llr_req_o.wmask = llr_access_wmask;

  assign access_support_req_o.valid = table_access && is_support;
  assign access_support_req_o.write = req.write;
  assign access_support_req_o.addr = support_access_addr;
  assign access_support_req_o.wdata = support_access_wdata;
  assign access_support_req_o.wmask = support_access_wmask;

  // table access answers in the cycle after its RAM cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_done_q <= 1'b0;
    end else begin
      table_done_q <= llr_access_grant_i || support_access_grant_i;
    end
  end

  // DEM words written since reset, so the commit copy takes the DEM rows too
  assign dem_write_granted = req.write
                             && ((llr_access_grant_i && is_llr && is_llr_dem)
                                 || (support_access_grant_i && is_support && is_support_dem));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dem_written_q <= 1'b0;
    end else if (dem_write_granted) begin
      dem_written_q <= 1'b1;
    end
  end

  assign access_tables_dem_written_o = dem_written_q;

  assign support_lanes = support_access_rdata_i[int'(support_logical)*Z_MAX+:Z_MAX];

  always_comb begin
    table_word = '0;
    if (is_llr) begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (int'(llr_word) == lane / LLR_LANES_PER_WORD) begin
          table_word[LLR_W*(lane%LLR_LANES_PER_WORD)+:LLR_W] =
              llr_access_rdata_i[LLR_W*lane+:LLR_W];
        end
      end
    end else begin
      for (int lane = 0; lane < Z_MAX; lane++) begin
        if (int'(support_half) == lane / APB_DATA_W) begin
          table_word[lane%APB_DATA_W] = support_lanes[lane];
        end
      end
    end
  end

  // response
  assign is_aligned = (req.addr[1:0] == 2'b00);
  assign immediate_done = req.valid && !table_done_q && (!is_aligned || !is_table || write_refused);

  // The flop-field read data is qualified by its address alone, as the register file
  // takes rdata only with done. The field image is 0 away from every field, so neither the
  // data nor done waits for the field decode, which sits on the APB address path.
  always_comb begin
    store_regfile_cfg_rsp_o = '0;
    if (!table_done_q && !req.write && is_aligned) begin
      store_regfile_cfg_rsp_o.rdata = fields_access_rdata_i;
    end
    if (immediate_done) begin
      store_regfile_cfg_rsp_o.done  = 1'b1;
      store_regfile_cfg_rsp_o.error = !is_mapped || write_refused;
    end else if (table_done_q) begin
      store_regfile_cfg_rsp_o.done = 1'b1;
      if (!req.write) begin
        store_regfile_cfg_rsp_o.rdata = table_word;
      end
    end
  end

endmodule
