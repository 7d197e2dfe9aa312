[tasks]
bmc_z2 cover_z2: z2
bmc_z3 cover_z3: z3
bmc_z4 cover_z4: z4
bmc_z2 bmc_z3 bmc_z4: bmc
cover_z2 cover_z3 cover_z4: cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
z2: read_slang -DIMB_SMALL -G PROPERTY=4 -G FIXED_CODE=0 -G BANK_Z=2 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
z3: read_slang -DIMB_SMALL -G PROPERTY=4 -G FIXED_CODE=0 -G BANK_Z=3 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
z4: read_slang -DIMB_SMALL -G PROPERTY=4 -G FIXED_CODE=0 -G BANK_Z=4 imb_pkg.sv imb_ram_1p.sv imb_fifo.sv imb_benes.sv imb_shifter.sv imb_shifter_net.sv imb_posterior.sv imb_check_state.sv imb_cnp.sv imb_cn_array.sv imb_scheduler.sv imb_convergence.sv imb_core_carry.sv imb_core_attempt.sv imb_core_osd.sv imb_core_init.sv imb_core_control.sv imb_core.sv imb_confidence.sv imb_formal_core.sv --top imb_formal_core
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
