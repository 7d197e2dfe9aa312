rtl/imb_pkg.sv
rtl/imb_check_state.sv
rtl/imb_cnp.sv
rtl/imb_cn_array.sv
dv/sva/imb_cn_array_sva.sv
dv/unit/cn_array/tb_cn_array.sv
