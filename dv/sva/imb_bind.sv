bind imb_top imb_apb_sva u_apb_sva (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .psel   (psel_i),
  .penable(penable_i),
  .pwrite (pwrite_i),
  .paddr  (paddr_i),
  .pwdata (pwdata_i),
  .pstrb  (pstrb_i),
  .pprot  (pprot_i),
  .prdata (prdata_o),
  .pready (pready_o),
  .pslverr(pslverr_o)
);

bind imb_top imb_axis_sva #(
  .DATA_W         (imb_pkg::AXIS_DATA_W),
  .USER_W         (imb_pkg::TUSER_W),
  .RESET_READY_LOW(1'b1)
) u_syndrome_axis_sva (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .tvalid(s_axis_tvalid_i),
  .tready(s_axis_tready_o),
  .tdata (s_axis_tdata_i),
  .tuser (imb_pkg::TUSER_W'(s_axis_tuser_i)),
  .tlast (s_axis_tlast_i)
);

bind imb_top imb_axis_sva #(
  .DATA_W         (imb_pkg::AXIS_DATA_W),
  .USER_W         (1),
  .RESET_VALID_LOW(1'b1)
) u_decision_axis_sva (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .tvalid(m_axis_tvalid_o),
  .tready(m_axis_tready_i),
  .tdata (m_axis_tdata_o),
  .tuser (1'b0),
  .tlast (m_axis_tlast_o)
);

bind imb_top imb_top_sva u_top_sva (.*);
bind imb_regfile imb_regfile_sva u_regfile_sva (.*);
bind imb_ingest imb_ingest_sva u_ingest_sva (.*);
bind imb_ingest_slice imb_ingest_slice_sva #(
  .WIDTH(WIDTH)
) u_slice_sva (.*);
bind imb_code_store imb_code_store_sva u_code_store_sva (
  .*,
  .job_count_q      (u_banks.job_count_q),
  .commit_start     (u_banks.commit_start),
  .check_done       (u_banks.check_done),
  .check_error      (u_banks.check_error),
  .shadow_cfg       (banks_fields_shadow_cfg),
  .flop_copy        (banks_table_copy_start),
  .flop_write_q     (access_fields_write.valid),
  .llr_copy_busy    (llr_banks_copy_busy),
  .support_copy_busy(support_banks_copy_busy)
);
bind imb_core imb_core_sva u_core_sva (
  .*,
  .post_init_valid     (init_post_write.valid),
  .post_init_col       (init_post_write.col),
  .post_init_word      (init_post_write.word),
  .conf_done_q         (u_control.conf_done_q),
  .conf_start          (u_control.conf_start),
  .conf_busy_q         (u_control.conf_busy_q),
  .window_end          (u_control.window_end),
  .window_zero_q       (u_control.window_zero_q),
  .job_cfg_q           (u_control.job_cfg_q),
  .attempt_converged_q (u_control.u_attempt.converged_q),
  .attempt_iterations_q(u_control.u_attempt.iterations_q),
  .attempt_confidence_q(u_control.u_attempt.confidence_q),
  .attempt_correction_q(u_control.u_attempt.correction_q)
);
bind imb_posterior imb_posterior_sva u_posterior_sva (.*);
bind imb_shifter_net imb_shifter_net_sva u_shifter_net_sva (.*);
bind imb_cn_array imb_cn_array_sva u_cn_array_sva (.*);
bind imb_confidence imb_confidence_sva u_confidence_sva (.*);
bind imb_osd_select imb_osd_select_sva u_osd_select_sva (.*);
bind imb_decision imb_decision_sva u_decision_sva (.*);
bind imb_stats imb_stats_sva u_stats_sva (.*);
bind imb_fifo imb_fifo_sva #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_sva (.*);
bind imb_ram_1p imb_ram_1p_sva #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_ram_sva (.*);
bind imb_osd imb_osd_sva u_osd_sva (
  .*,
  .sequencer_idle             (state_q == OSD_IDLE),
  .elim_first                 (first_q),
  .elim_column_q              (u_elim.column_q),
  .elim_current               (u_elim.current),
  .elim_current_valid         (u_elim.current_valid),
  .elim_current_combination   (u_elim.current_combination),
  .elim_residual_q            (u_elim.residual_q),
  .elim_residual_combination_q(u_elim.residual_combination_q),
  .elim_pivot_check           (u_elim.pivot_check),
  .elim_sweep_valid           (elim_sweep_result.valid),
  .elim_sweep_solved          (elim_sweep_result.solved)
);
