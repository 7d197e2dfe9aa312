[tasks]
bmc
cover
progress

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 90
progress: mode prove

[engines]
# the full proof of the order rules is task order of extra/core_order_osd_full
bmc: abc bmc3
cover: smtbmc yices
# constant and stuck flops of the fixed code are swept out before the proof
progress: abc scleanup; pdr

[script]
bmc: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=0 -G PROGRESS=0 -G OSD=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
cover: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=0 -G PROGRESS=1 -G OSD=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
progress: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=1 -G PROGRESS=1 -G OSD=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
select -assert-count 5 w:*u_core.post_core_read_word_s1 w:*u_core.post_core_wb_flip_s4 w:*u_core.shift_cn_word_s2 w:*u_core.cn_core_delta_s4 w:*u_core.core_conf_post_word_o
cutpoint w:*u_core.post_core_read_word_s1 w:*u_core.post_core_wb_flip_s4 w:*u_core.shift_cn_word_s2 w:*u_core.cn_core_delta_s4 w:*u_core.core_conf_post_word_o
prep -top imb_formal_core
# The order rules are proved for any bank by task bmc and in full by extra/core_order_osd_full. This task keeps
# only the progress bound, selected by its source line, which the count check guards.
progress: select -assert-count 1 t:$check a:src=*imb_formal_core.sv:900.* %i
progress: chformal -assert -remove t:$check a:src=*imb_formal_core.sv:900.* %i %n
progress: select -assert-count 1 t:$check r:FLAVOR=assert %i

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
