[tasks]
order
progress
cover
bmc_dem
progress_dem
cover_dem

[options]
order: mode prove
progress: mode prove
cover: mode cover
cover: depth 40
bmc_dem: mode bmc
bmc_dem: depth 30
progress_dem: mode prove
cover_dem: mode cover
cover_dem: depth 40

[engines]
# the idle rules proved by core_idle are assumed as lemmas
order: abc pdr
# constant and stuck flops of the fixed code are swept out before the proof
progress: abc scleanup; pdr
cover: smtbmc yices
bmc_dem: abc bmc3
progress_dem: abc scleanup; pdr
cover_dem: smtbmc yices

[script]
order: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=0 -G PROGRESS=0 -G IDLE_LEMMAS=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
progress: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=1 -G PROGRESS=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
cover: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=0 -G PROGRESS=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
bmc_dem: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=0 -G PROGRESS=1 -G DEM=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
progress_dem: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=1 -G PROGRESS=1 -G DEM=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
cover_dem: read_slang -DIMB_SMALL -G PROPERTY=0 -G FIXED_CODE=0 -G PROGRESS=1 -G DEM=1 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
select -assert-count 5 w:*u_core.post_core_read_word_s1 w:*u_core.post_core_wb_flip_s4 w:*u_core.shift_cn_word_s2 w:*u_core.cn_core_delta_s4 w:*u_core.core_conf_post_word_o
cutpoint w:*u_core.post_core_read_word_s1 w:*u_core.post_core_wb_flip_s4 w:*u_core.shift_cn_word_s2 w:*u_core.cn_core_delta_s4 w:*u_core.core_conf_post_word_o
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
