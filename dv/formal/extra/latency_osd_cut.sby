[tasks]
prove_z4

[options]
mode prove

[engines]
# constant and stuck flops of the fixed code are swept out before the proof
abc scleanup; pdr

[script]
read_slang -DIMB_SMALL -G PROPERTY=2 -G FIXED_CODE=1 -G READY_ALWAYS=1 -G TEST_Z=4 -G OSD=1 -G DATA_CUT=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
select -assert-count 8 w:*u_core.conv_core_converged w:*u_core.u_init.init_erased_q w:*u_core.syndrome_s2_q w:*u_core.post_core_read_word_s1 w:*u_core.post_core_wb_flip_s4 w:*u_core.shift_cn_word_s2 w:*u_core.cn_core_delta_s4 w:*u_core.core_conf_post_word_o
cutpoint w:*u_core.conv_core_converged w:*u_core.u_init.init_erased_q w:*u_core.syndrome_s2_q w:*u_core.post_core_read_word_s1 w:*u_core.post_core_wb_flip_s4 w:*u_core.shift_cn_word_s2 w:*u_core.cn_core_delta_s4 w:*u_core.core_conf_post_word_o
prep -top imb_formal_core

[files]
rtl/imb_pkg.sv
rtl/imb_ram_1p.sv
rtl/imb_fifo.sv
rtl/imb_benes.sv
rtl/imb_shifter.sv
rtl/imb_shifter_net.sv
rtl/imb_posterior.sv
rtl/imb_check_state.sv
rtl/imb_cnp.sv
rtl/imb_cn_array.sv
rtl/imb_scheduler.sv
rtl/imb_convergence.sv
rtl/imb_core_carry.sv
rtl/imb_core_attempt.sv
rtl/imb_core_osd.sv
rtl/imb_core_init.sv
rtl/imb_core_control.sv
rtl/imb_core.sv
rtl/imb_confidence.sv
dv/formal/imb_formal_core.sv
