dv/sva/imb_apb_sva.sv
dv/sva/imb_axis_sva.sv
dv/sva/imb_fifo_sva.sv
dv/sva/imb_ram_1p_sva.sv
dv/sva/imb_regfile_sva.sv
dv/sva/imb_ingest_slice_sva.sv
dv/sva/imb_ingest_sva.sv
dv/sva/imb_code_store_sva.sv
dv/sva/imb_core_sva.sv
dv/sva/imb_posterior_sva.sv
dv/sva/imb_shifter_net_sva.sv
dv/sva/imb_cn_array_sva.sv
dv/sva/imb_confidence_sva.sv
dv/sva/imb_decision_sva.sv
dv/sva/imb_stats_sva.sv
dv/sva/imb_osd_select_sva.sv
dv/sva/imb_osd_sva.sv
dv/sva/imb_formal_mirror_sva.sv
dv/sva/imb_top_sva.sv
dv/sva/imb_bind.sv
