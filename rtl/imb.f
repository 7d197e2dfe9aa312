rtl/imb_pkg.sv
rtl/imb_ram_1p.sv
rtl/imb_fifo.sv
rtl/imb_shifter.sv
rtl/imb_benes.sv
rtl/imb_shifter_net.sv
rtl/imb_posterior.sv
rtl/imb_check_state.sv
rtl/imb_cnp.sv
rtl/imb_cn_array.sv
rtl/imb_scheduler.sv
rtl/imb_convergence.sv
rtl/imb_core_carry.sv
rtl/imb_core_attempt.sv
rtl/imb_osd_threshold.sv
rtl/imb_osd_rank.sv
rtl/imb_osd_select.sv
rtl/imb_osd_build.sv
rtl/imb_osd_elim.sv
rtl/imb_osd_sweep.sv
rtl/imb_osd.sv
rtl/imb_core_osd.sv
rtl/imb_core_init.sv
rtl/imb_core_control.sv
rtl/imb_core.sv
rtl/imb_ingest_slice.sv
rtl/imb_ingest.sv
rtl/imb_regfile.sv
rtl/imb_commit_check.sv
rtl/imb_store_table.sv
rtl/imb_store_fields.sv
rtl/imb_store_access.sv
rtl/imb_store_banks.sv
rtl/imb_code_store.sv
rtl/imb_confidence.sv
rtl/imb_decision.sv
rtl/imb_stats.sv
rtl/imb_top.sv
