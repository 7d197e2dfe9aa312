module imb_code_store
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration access and commit
    input  cfg_req_t      regfile_store_cfg_req_i,
    output cfg_rsp_t      store_regfile_cfg_rsp_o,
    input  logic          regfile_store_commit_i,
    output store_status_t store_regfile_status_o,

    // banks
    output bank_cfg_array_t                            store_cfg_o,
    output logic                                       store_active_bank_o,
    output logic                                       store_configured_o,
    output logic             [BANKS-1:0][CYCLES_W-1:0] store_job_cycles_o,
    output bank_perm_array_t                           store_perm_o,
    output bank_view_array_t                           store_view_o,

    // jobs in flight per bank
    input bank_event_t ingest_store_bind_i,
    input bank_event_t decision_store_release_i,

    // table reads
    input  table_req_t                     core_store_llr_req_i,
    output logic       [    LLR_ROW_W-1:0] store_core_llr_rdata_o,
    input  table_req_t                     conf_store_support_req_i,
    output logic       [SUPPORT_ROW_W-1:0] store_conf_support_rdata_o
);

  // flop fields and shadow writes
  logic            [   APB_ADDR_W-1:0]                 access_fields_addr;
  logic                                                fields_access_flop;
  logic            [   APB_DATA_W-1:0]                 fields_access_rdata;
  cfg_write_t                                          access_fields_write;
  bank_write_t                                         fields_banks_write;

  // commit state
  bank_cfg_t                                           banks_fields_shadow_cfg;
  logic                                                banks_access_busy;
  logic                                                banks_access_shadow_bank;
  logic                                                banks_table_copy_start;

  // permutation slots and the DEM table rows
  bank_perm_t                                          banks_fields_shadow_perm;
  logic            [       MB_MAX-1:0][PERM_SLOTS-1:0] fields_banks_perm_write;
  bank_perm_t                                          fields_banks_perm;
  logic                                                access_tables_dem_written;

  // tables
  llr_access_t                                         access_llr_req;
  support_access_t                                     access_support_req;
  logic                                                llr_access_grant;
  logic                                                support_access_grant;
  logic                                                llr_banks_copy_busy;
  logic                                                support_banks_copy_busy;
  logic                                                llr_ram_req;
  logic                                                llr_ram_we;
  logic            [ TABLE_ADDR_W-1:0]                 llr_ram_addr;
  logic            [    LLR_ROW_W-1:0]                 llr_ram_wdata;
  logic            [    LLR_ROW_W-1:0]                 llr_ram_wmask;
  logic            [    LLR_ROW_W-1:0]                 llr_ram_rdata;
  logic                                                support_ram_req;
  logic                                                support_ram_we;
  logic            [ TABLE_ADDR_W-1:0]                 support_ram_addr;
  logic            [SUPPORT_ROW_W-1:0]                 support_ram_wdata;
  logic            [SUPPORT_ROW_W-1:0]                 support_ram_wmask;
  logic            [SUPPORT_ROW_W-1:0]                 support_ram_rdata;

  // configuration access
  imb_store_access u_access (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .regfile_store_cfg_req_i    (regfile_store_cfg_req_i),
      .store_regfile_cfg_rsp_o    (store_regfile_cfg_rsp_o),
      .access_fields_addr_o       (access_fields_addr),
      .fields_access_flop_i       (fields_access_flop),
      .fields_access_rdata_i      (fields_access_rdata),
      .access_fields_write_o      (access_fields_write),
      .banks_access_busy_i        (banks_access_busy),
      .banks_access_shadow_bank_i (banks_access_shadow_bank),
      .access_llr_req_o           (access_llr_req),
      .llr_access_grant_i         (llr_access_grant),
      .llr_access_rdata_i         (llr_ram_rdata),
      .access_support_req_o       (access_support_req),
      .support_access_grant_i     (support_access_grant),
      .support_access_rdata_i     (support_ram_rdata),
      .access_tables_dem_written_o(access_tables_dem_written)
  );

  imb_store_fields u_fields (
      .access_fields_addr_i      (access_fields_addr),
      .fields_access_flop_o      (fields_access_flop),
      .fields_access_rdata_o     (fields_access_rdata),
      .access_fields_write_i     (access_fields_write),
      .banks_fields_shadow_cfg_i (banks_fields_shadow_cfg),
      .fields_banks_write_o      (fields_banks_write),
      .banks_fields_shadow_perm_i(banks_fields_shadow_perm),
      .fields_banks_perm_write_o (fields_banks_perm_write),
      .fields_banks_perm_o       (fields_banks_perm)
  );

  // banks and commit sequence
  imb_store_banks u_banks (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .regfile_store_commit_i    (regfile_store_commit_i),
      .store_regfile_status_o    (store_regfile_status_o),
      .fields_banks_write_i      (fields_banks_write),
      .banks_fields_shadow_cfg_o (banks_fields_shadow_cfg),
      .banks_access_busy_o       (banks_access_busy),
      .banks_access_shadow_bank_o(banks_access_shadow_bank),
      .fields_banks_perm_write_i (fields_banks_perm_write),
      .fields_banks_perm_i       (fields_banks_perm),
      .banks_fields_shadow_perm_o(banks_fields_shadow_perm),
      .banks_table_copy_start_o  (banks_table_copy_start),
      .llr_banks_copy_busy_i     (llr_banks_copy_busy),
      .support_banks_copy_busy_i (support_banks_copy_busy),
      .store_cfg_o               (store_cfg_o),
      .store_active_bank_o       (store_active_bank_o),
      .store_configured_o        (store_configured_o),
      .store_job_cycles_o        (store_job_cycles_o),
      .store_perm_o              (store_perm_o),
      .store_view_o              (store_view_o),
      .ingest_store_bind_i       (ingest_store_bind_i),
      .decision_store_release_i  (decision_store_release_i)
  );

  // tables
  imb_store_table #(
      .WIDTH(LLR_ROW_W)
  ) u_llr_table (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .datapath_table_req_i    (core_store_llr_req_i),
      .store_table_copy_start_i(banks_table_copy_start),
      .store_table_copy_bank_i (store_active_bank_o),
      .store_table_copy_dem_i  (access_tables_dem_written),
      .table_store_copy_busy_o (llr_banks_copy_busy),
      .store_table_access_i    (access_llr_req.valid),
      .store_table_write_i     (access_llr_req.write),
      .store_table_addr_i      (access_llr_req.addr),
      .store_table_wdata_i     (access_llr_req.wdata),
      .store_table_wmask_i     (access_llr_req.wmask),
      .table_store_grant_o     (llr_access_grant),
      .table_ram_req_o         (llr_ram_req),
      .table_ram_we_o          (llr_ram_we),
      .table_ram_addr_o        (llr_ram_addr),
      .table_ram_wdata_o       (llr_ram_wdata),
      .table_ram_wmask_o       (llr_ram_wmask),
      .ram_table_rdata_i       (llr_ram_rdata)
  );

  imb_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(LLR_ROW_W)
  ) u_llr_ram (
      .clk_i  (clk_i),
      .req_i  (llr_ram_req),
      .we_i   (llr_ram_we),
      .addr_i (llr_ram_addr),
      .wdata_i(llr_ram_wdata),
      .wmask_i(llr_ram_wmask),
      .rdata_o(llr_ram_rdata)
  );

  imb_store_table #(
      .WIDTH(SUPPORT_ROW_W)
  ) u_support_table (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .datapath_table_req_i    (conf_store_support_req_i),
      .store_table_copy_start_i(banks_table_copy_start),
      .store_table_copy_bank_i (store_active_bank_o),
      .store_table_copy_dem_i  (access_tables_dem_written),
      .table_store_copy_busy_o (support_banks_copy_busy),
      .store_table_access_i    (access_support_req.valid),
      .store_table_write_i     (access_support_req.write),
      .store_table_addr_i      (access_support_req.addr),
      .store_table_wdata_i     (access_support_req.wdata),
      .store_table_wmask_i     (access_support_req.wmask),
      .table_store_grant_o     (support_access_grant),
      .table_ram_req_o         (support_ram_req),
      .table_ram_we_o          (support_ram_we),
      .table_ram_addr_o        (support_ram_addr),
      .table_ram_wdata_o       (support_ram_wdata),
      .table_ram_wmask_o       (support_ram_wmask),
      .ram_table_rdata_i       (support_ram_rdata)
  );

  imb_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(SUPPORT_ROW_W)
  ) u_support_ram (
      .clk_i  (clk_i),
      .req_i  (support_ram_req),
      .we_i   (support_ram_we),
      .addr_i (support_ram_addr),
      .wdata_i(support_ram_wdata),
      .wmask_i(support_ram_wmask),
      .rdata_o(support_ram_rdata)
  );

  assign store_core_llr_rdata_o = llr_ram_rdata;
  assign store_conf_support_rdata_o = support_ram_rdata;

endmodule
