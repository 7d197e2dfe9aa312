rtl/imb_pkg.sv
rtl/imb_shifter.sv
rtl/imb_benes.sv
rtl/imb_shifter_net.sv
dv/sva/imb_shifter_net_sva.sv
dv/unit/benes/tb_benes.sv
