module imb_formal_core_osd
  import imb_pkg::*;
#(
    // property of the core harness, 4 for none
    parameter int unsigned PROPERTY = 3,
    // 1 adds the OSD rules below
    parameter bit JOIN = 1'b1,
    parameter bit FIXED_CODE = 1'b0,
    parameter bit PROGRESS = 1'b1,
    parameter bit READY_ALWAYS = 1'b0,
    parameter int unsigned TEST_Z = 3,
    parameter bit WINDOW_FIRST_FREE = 1'b0,
    parameter bit SLIDING = 1'b1,
    parameter bit DEM = 1'b0
) (
    input logic                                 clk_i,
    input bank_cfg_array_t                      free_cfg_i,
    input bank_perm_array_t                     free_perm_i,
    input job_desc_t                            ingest_core_desc_i,
    input logic                                 ingest_core_desc_valid_i,
    input window_syndrome_t [      WINDOWS-1:0] ingest_core_syndrome_i,
    input flag_words_t                          free_flags_i,
    input logic             [    LLR_ROW_W-1:0] store_core_llr_rdata_i,
    input logic             [SUPPORT_ROW_W-1:0] store_conf_support_rdata_i,
    input logic             [      WINDOWS-1:0] decision_core_expired_i,
    input logic                                 decision_core_token_ready_i,
    input logic                                 watch_choose_i,
    input logic                                 window_first_i,
    input logic             [        COL_W-1:0] free_osd_post_col_i,
    input osd_result_t                          free_osd_result_i,
    input window_syndrome_t                     free_osd_patch_i,
    input osd_event_t                           free_osd_event_i
);

  imb_formal_core #(
      .PROPERTY         (PROPERTY),
      .FIXED_CODE       (FIXED_CODE),
      .READY_ALWAYS     (READY_ALWAYS),
      .PROGRESS         (PROGRESS),
      .TEST_Z           (TEST_Z),
      .WINDOW_FIRST_FREE(WINDOW_FIRST_FREE),
      .SLIDING          (SLIDING),
      .OSD              (1'b1),
      .DEM              (DEM)
  ) u_harness (
      .clk_i                      (clk_i),
      .free_cfg_i                 (free_cfg_i),
      .free_perm_i                (free_perm_i),
      .ingest_core_desc_i         (ingest_core_desc_i),
      .ingest_core_desc_valid_i   (ingest_core_desc_valid_i),
      .ingest_core_syndrome_i     (ingest_core_syndrome_i),
      .free_flags_i               (free_flags_i),
      .store_core_llr_rdata_i     (store_core_llr_rdata_i),
      .store_conf_support_rdata_i (store_conf_support_rdata_i),
      .decision_core_expired_i    (decision_core_expired_i),
      .decision_core_token_ready_i(decision_core_token_ready_i),
      .watch_choose_i             (watch_choose_i),
      .window_first_i             (window_first_i),
      .free_osd_post_col_i        (free_osd_post_col_i),
      .free_osd_result_i          (free_osd_result_i),
      .free_osd_patch_i           (free_osd_patch_i),
      .free_osd_event_i           (free_osd_event_i)
  );

  logic                          rst_ni;
  osd_start_t                    start;
  logic                          abort;
  logic                          pending;
  logic                          tap_clear;
  logic                          tap_valid;
  logic                          core_idle;
  logic                          core_osd;
  logic             [NB_MAX-1:0] code_columns;
  logic             [NB_MAX-1:0] post_we;
  row_slots_t       [MB_MAX-1:0] rows_last_q;
  window_syndrome_t              residual_last_q;
  lane_mask_t                    lanes_last_q;
  lane_mask_t                    dem_active_last_q;
  logic                          pending_last_q;

  assign rst_ni = u_harness.rst_ni;
  assign start = u_harness.core_osd_start;
  assign abort = u_harness.core_osd_abort;
  assign pending = u_harness.osd_pending_q;
  assign tap_clear = u_harness.core_conf_start.valid;
  assign tap_valid = u_harness.u_confidence.conf_osd_tap_valid_o;
  assign post_we = u_harness.u_core.u_posterior.post_we;

  // core states
  assign core_idle = (u_harness.u_core.u_control.state_q == CORE_IDLE);
  assign core_osd = (u_harness.u_core.u_control.state_q == CORE_OSD);

  always_comb begin
    for (int col = 0; col < NB_MAX; col++) begin
      code_columns[col] = (NB_W'(col) < u_harness.u_core.u_control.job_cfg_q.geometry.nb);
    end
  end

  always_ff @(posedge clk_i) begin
    rows_last_q <= u_harness.core_osd_rows;
    residual_last_q <= u_harness.core_osd_residual;
    lanes_last_q <= u_harness.core_osd_lane_valid;
    dem_active_last_q <= u_harness.core_osd_dem_active;
    pending_last_q <= pending;
  end

  if (JOIN) begin : g_join
    // The job keeps the fields of its bank. This helps the start check below,
    // which otherwise has to rediscover it from the constant configuration.
    always_comb begin
      if (rst_ni && !core_idle) begin
        assert (u_harness.u_core.u_control.job_cfg_q.osd
                == u_harness.store_cfg[u_harness.u_core.u_control.job_q.bank].osd);
        assert (u_harness.u_core.u_control.job_cfg_q.geometry
                == u_harness.store_cfg[u_harness.u_core.u_control.job_q.bank].geometry);
      end
    end

    // what the unit proofs of imb_osd assume of the core
    always_comb begin
      if (rst_ni) begin
        assert (!start.valid || ((start.k >= OSD_K_W'(1)) && (start.k <= OSD_K_W'(K_MAX))
                                 && (start.order <= OSD_ORDER_W'(OSD_ORDER_MAX))
                                 && (start.mb >= MB_W'(1)) && (start.mb <= MB_W'(MB_MAX))
                                 && (start.nb >= NB_W'(1)) && (start.nb <= NB_W'(NB_MAX))
                                 && (start.z >= Z_W'(2)) && (start.z <= Z_W'(Z_MAX))));
        assert (!start.valid || (!pending && !abort));
        assert (!pending || (!tap_clear && !tap_valid));
        assert (!abort || pending);
      end
    end

    // the job seen by a pass does not change under it
    always_comb begin
      if (rst_ni && pending_last_q && pending) begin
        assert (u_harness.core_osd_rows == rows_last_q);
        assert (u_harness.core_osd_residual == residual_last_q);
        assert (u_harness.core_osd_lane_valid == lanes_last_q);
        assert (u_harness.core_osd_dem_active == dem_active_last_q);
      end
    end

    // no pass outlives its job, and the posteriors hold while one runs
    always_comb begin
      if (rst_ni) begin
        assert (!core_idle || (!pending && !start.valid && !abort));
        assert (!pending || core_osd);
        assert (!core_osd || ((post_we & code_columns) == '0));
      end
    end

    always_comb begin
      if (rst_ni) begin
        cover (abort);
        cover (u_harness.osd_result_valid && core_osd);
        cover (u_harness.osd_result_valid && core_osd && u_harness.u_core.u_control.job_q.middle);
      end
    end
  end

endmodule
