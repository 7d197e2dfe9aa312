[tasks]
time cover_time: timing
time_dem cover_time_dem: timing_dem
solved cover_solved: solving
cover_time cover_time_dem cover_solved: cover

[options]
time: mode prove
time_dem: mode prove
solved: mode bmc
solved: depth 27
cover: mode cover
cover: depth 44

[engines]
time: abc pdr
time_dem: abc pdr
solved: abc bmc3
cover: smtbmc yices

[script]
timing: read_slang -DIMB_SMALL -G PROPERTY=0 imb_pkg.sv imb_osd_threshold.sv imb_osd_rank.sv imb_osd_select.sv imb_osd_build.sv imb_osd_elim.sv imb_osd_sweep.sv imb_osd.sv imb_formal_osd.sv --top imb_formal_osd
timing_dem: read_slang -DIMB_SMALL -G PROPERTY=0 -G DEM=1 imb_pkg.sv imb_osd_threshold.sv imb_osd_rank.sv imb_osd_select.sv imb_osd_build.sv imb_osd_elim.sv imb_osd_sweep.sv imb_osd.sv imb_formal_osd.sv --top imb_formal_osd
solving: read_slang -DIMB_SMALL -G PROPERTY=1 imb_pkg.sv imb_osd_threshold.sv imb_osd_rank.sv imb_osd_select.sv imb_osd_build.sv imb_osd_elim.sv imb_osd_sweep.sv imb_osd.sv imb_formal_osd.sv --top imb_formal_osd
solving: select -assert-count 1 w:*u_osd.u_sweep.cost_s2_q
solving: cutpoint w:*u_osd.u_sweep.cost_s2_q
prep -top imb_formal_osd

[files]
rtl/imb_pkg.sv
rtl/imb_osd_threshold.sv
rtl/imb_osd_rank.sv
rtl/imb_osd_select.sv
rtl/imb_osd_build.sv
rtl/imb_osd_elim.sv
rtl/imb_osd_sweep.sv
rtl/imb_osd.sv
dv/formal/imb_formal_osd.sv
