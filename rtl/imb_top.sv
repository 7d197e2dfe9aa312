module imb_top
  import imb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // control
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // syndrome stream
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,
    input  logic [AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic [    TUSER_W-1:0] s_axis_tuser_i,
    input  logic                   s_axis_tlast_i,

    // decision stream
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic                   m_axis_tlast_o
);

  // register file
  logic                                               regfile_ingest_enable;
  logic                                               regfile_ingest_flush;
  logic                                               regfile_store_commit;
  logic                                               regfile_stats_snapshot;
  logic                                               regfile_stats_clear;
  cfg_req_t                                           regfile_store_cfg_req;
  cfg_rsp_t                                           store_regfile_cfg_rsp;
  store_status_t                                      store_regfile_status;
  stats_snapshot_t                                    stats_regfile_snapshot;
  ingest_event_t                                      ingest_event;
  logic                                               core_regfile_busy;

  // code store
  bank_cfg_array_t                                    store_cfg;
  flag_words_t     [     WINDOWS-1:0]                ingest_core_flags;
  logic                                               store_active_bank;
  logic                                               store_configured;
  logic             [        BANKS-1:0][CYCLES_W-1:0] store_job_cycles;
  bank_perm_array_t                                   store_perm;
  bank_view_array_t                                   store_view;
  table_req_t                                         core_store_llr_req;
  logic             [    LLR_ROW_W-1:0]               store_core_llr_rdata;
  table_req_t                                         conf_store_support_req;
  table_req_t                                         osd_store_support_req;
  table_req_t                                         support_store_req;
  logic             [SUPPORT_ROW_W-1:0]               store_support_rdata;
  bank_event_t                                        ingest_store_bind;
  bank_event_t                                        decision_store_release;

  // ingest to core
  job_desc_t                                          ingest_core_desc;
  logic                                               ingest_core_desc_valid;
  logic                                               core_ingest_desc_ready;
  window_syndrome_t [      WINDOWS-1:0]               ingest_core_syndrome;
  window_event_t                                      core_ingest_release;
  carry_write_t                                       core_ingest_carry;
  logic             [     CYCLES_W-1:0]               core_ingest_remaining;
  close_event_t                                       ingest_decision_close;

  // core to confidence and decision
  conf_start_t                                        core_conf_start;
  conf_result_t                                       conf_core_result;
  logic             [        COL_W-1:0]               conf_core_post_col;
  post_word_t                                         core_conf_post_word;
  core_token_t                                        core_decision_token;
  logic                                               core_decision_token_valid;
  logic                                               decision_core_token_ready;
  logic             [      WINDOWS-1:0]               decision_core_expired;
  stats_event_t                                       decision_stats_event;
  logic                                               core_stats_window;
  logic                                               conf_osd_tap_valid;

  // core to post-processor
  osd_start_t                                         core_osd_start;
  logic                                               core_osd_abort;
  row_slots_t       [       MB_MAX-1:0]               core_osd_rows;
  window_syndrome_t                                   core_osd_residual;
  lane_mask_t                                         core_osd_lane_valid;
  lane_mask_t                                         core_osd_dem_active;
  logic             [        COL_W-1:0]               osd_core_post_col;
  osd_result_t                                        osd_core_result;
  window_syndrome_t                                   osd_core_patch;
  osd_event_t                                         osd_core_event;
  osd_event_t                                         core_stats_osd;

  imb_regfile u_regfile (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .psel_i                  (psel_i),
      .penable_i               (penable_i),
      .pwrite_i                (pwrite_i),
      .paddr_i                 (paddr_i),
      .pwdata_i                (pwdata_i),
      .pstrb_i                 (pstrb_i),
      .pprot_i                 (pprot_i),
      .prdata_o                (prdata_o),
      .pready_o                (pready_o),
      .pslverr_o               (pslverr_o),
      .irq_o                   (irq_o),
      .regfile_ingest_enable_o (regfile_ingest_enable),
      .regfile_ingest_flush_o  (regfile_ingest_flush),
      .regfile_store_cfg_req_o (regfile_store_cfg_req),
      .store_regfile_cfg_rsp_i (store_regfile_cfg_rsp),
      .regfile_store_commit_o  (regfile_store_commit),
      .store_regfile_status_i  (store_regfile_status),
      .ingest_regfile_event_i  (ingest_event),
      .core_regfile_busy_i     (core_regfile_busy),
      .decision_regfile_event_i(decision_stats_event),
      .regfile_stats_snapshot_o(regfile_stats_snapshot),
      .regfile_stats_clear_o   (regfile_stats_clear),
      .stats_regfile_snapshot_i(stats_regfile_snapshot)
  );

  imb_code_store u_code_store (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .regfile_store_cfg_req_i   (regfile_store_cfg_req),
      .store_regfile_cfg_rsp_o   (store_regfile_cfg_rsp),
      .regfile_store_commit_i    (regfile_store_commit),
      .store_regfile_status_o    (store_regfile_status),
      .store_cfg_o               (store_cfg),
      .store_active_bank_o       (store_active_bank),
      .store_configured_o        (store_configured),
      .store_job_cycles_o        (store_job_cycles),
      .store_perm_o              (store_perm),
      .store_view_o              (store_view),
      .ingest_store_bind_i       (ingest_store_bind),
      .decision_store_release_i  (decision_store_release),
      .core_store_llr_req_i      (core_store_llr_req),
      .store_core_llr_rdata_o    (store_core_llr_rdata),
      .conf_store_support_req_i  (support_store_req),
      .store_conf_support_rdata_o(store_support_rdata)
  );

  // The confidence pass ends before a post-processor pass starts, so the two
  // share the one support port without arbitration.
  assign support_store_req = osd_store_support_req.valid ? osd_store_support_req : conf_store_support_req;

  imb_ingest u_ingest (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .s_axis_tvalid_i         (s_axis_tvalid_i),
      .s_axis_tready_o         (s_axis_tready_o),
      .s_axis_tdata_i          (s_axis_tdata_i),
      .s_axis_tuser_i          (s_axis_tuser_i),
      .s_axis_tlast_i          (s_axis_tlast_i),
      .regfile_ingest_enable_i (regfile_ingest_enable),
      .regfile_ingest_flush_i  (regfile_ingest_flush),
      .store_cfg_i             (store_cfg),
      .store_active_bank_i     (store_active_bank),
      .store_configured_i      (store_configured),
      .store_job_cycles_i      (store_job_cycles),
      .ingest_store_bind_o     (ingest_store_bind),
      .core_ingest_remaining_i (core_ingest_remaining),
      .ingest_core_desc_o      (ingest_core_desc),
      .ingest_core_desc_valid_o(ingest_core_desc_valid),
      .core_ingest_desc_ready_i(core_ingest_desc_ready),
      .ingest_core_syndrome_o  (ingest_core_syndrome),
      .ingest_core_flags_o     (ingest_core_flags),
      .core_ingest_release_i   (core_ingest_release),
      .core_ingest_carry_i     (core_ingest_carry),
      .ingest_decision_close_o (ingest_decision_close),
      .ingest_event_o          (ingest_event)
  );

  imb_core u_core (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .store_cfg_i                (store_cfg),
      .store_perm_i               (store_perm),
      .ingest_core_desc_i         (ingest_core_desc),
      .ingest_core_desc_valid_i   (ingest_core_desc_valid),
      .core_ingest_desc_ready_o   (core_ingest_desc_ready),
      .ingest_core_syndrome_i     (ingest_core_syndrome),
      .core_ingest_release_o      (core_ingest_release),
      .core_ingest_carry_o        (core_ingest_carry),
      .core_ingest_remaining_o    (core_ingest_remaining),
      .store_job_cycles_i         (store_job_cycles),
      .core_store_llr_req_o       (core_store_llr_req),
      .store_core_llr_rdata_i     (store_core_llr_rdata),
      .ingest_core_flags_i        (ingest_core_flags),
      .core_conf_start_o          (core_conf_start),
      .conf_core_result_i         (conf_core_result),
      .conf_core_post_col_i       (conf_core_post_col),
      .core_conf_post_word_o      (core_conf_post_word),
      .core_osd_start_o           (core_osd_start),
      .core_osd_abort_o           (core_osd_abort),
      .core_osd_rows_o            (core_osd_rows),
      .core_osd_residual_o        (core_osd_residual),
      .core_osd_lane_valid_o      (core_osd_lane_valid),
      .core_osd_dem_active_o      (core_osd_dem_active),
      .osd_core_post_col_i        (osd_core_post_col),
      .osd_core_result_i          (osd_core_result),
      .osd_core_patch_i           (osd_core_patch),
      .osd_core_event_i           (osd_core_event),
      .decision_core_expired_i    (decision_core_expired),
      .core_decision_token_o      (core_decision_token),
      .core_decision_token_valid_o(core_decision_token_valid),
      .decision_core_token_ready_i(decision_core_token_ready),
      .core_regfile_busy_o        (core_regfile_busy),
      .core_stats_window_o        (core_stats_window),
      .core_stats_osd_o           (core_stats_osd)
  );

  imb_confidence u_confidence (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_conf_start_i         (core_conf_start),
      .conf_core_result_o        (conf_core_result),
      .conf_core_post_col_o      (conf_core_post_col),
      .core_conf_post_word_i     (core_conf_post_word),
      .conf_osd_tap_valid_o      (conf_osd_tap_valid),
      .conf_store_support_req_o  (conf_store_support_req),
      .store_conf_support_rdata_i(store_support_rdata)
  );

  // the first walk of the post-processor is tapped from the confidence pass
  imb_osd u_osd (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_osd_start_i         (core_osd_start),
      .core_osd_abort_i         (core_osd_abort),
      .core_osd_rows_i          (core_osd_rows),
      .core_osd_residual_i      (core_osd_residual),
      .core_osd_tap_clear_i     (core_conf_start.valid),
      .core_osd_tap_valid_i     (conf_osd_tap_valid),
      .core_osd_tap_col_i       (conf_core_post_col),
      .core_osd_tap_word_i      (core_conf_post_word),
      .core_osd_lane_valid_i    (core_osd_lane_valid),
      .core_osd_dem_active_i    (core_osd_dem_active),
      .store_osd_view_i         (store_view),
      .osd_post_col_o           (osd_core_post_col),
      .post_osd_word_i          (core_conf_post_word),
      .osd_store_support_req_o  (osd_store_support_req),
      .store_osd_support_rdata_i(store_support_rdata),
      .osd_core_result_o        (osd_core_result),
      .osd_core_patch_o         (osd_core_patch),
      .osd_core_event_o         (osd_core_event)
  );

  imb_decision u_decision (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .store_cfg_i                (store_cfg),
      .core_decision_token_i      (core_decision_token),
      .core_decision_token_valid_i(core_decision_token_valid),
      .decision_core_token_ready_o(decision_core_token_ready),
      .ingest_decision_close_i    (ingest_decision_close),
      .decision_core_expired_o    (decision_core_expired),
      .decision_store_release_o   (decision_store_release),
      .m_axis_tvalid_o            (m_axis_tvalid_o),
      .m_axis_tready_i            (m_axis_tready_i),
      .m_axis_tdata_o             (m_axis_tdata_o),
      .m_axis_tlast_o             (m_axis_tlast_o),
      .decision_stats_event_o     (decision_stats_event)
  );

  imb_stats u_stats (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .decision_stats_event_i  (decision_stats_event),
      .ingest_stats_event_i    (ingest_event),
      .core_stats_window_i     (core_stats_window),
      .core_stats_osd_i        (core_stats_osd),
      .regfile_stats_snapshot_i(regfile_stats_snapshot),
      .regfile_stats_clear_i   (regfile_stats_clear),
      .stats_regfile_snapshot_o(stats_regfile_snapshot)
  );

endmodule
