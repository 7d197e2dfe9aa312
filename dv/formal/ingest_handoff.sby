[tasks]
prove
bmc_flags
cover
bmc_flags cover: flags

[options]
prove: mode prove
bmc_flags: mode bmc
bmc_flags: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc_flags: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DIMB_SMALL imb_pkg.sv imb_fifo.sv imb_ingest_slice.sv imb_ingest.sv imb_formal_ingest.sv --top imb_formal_ingest
flags: read_slang -DIMB_SMALL -G FLAGS=1 imb_pkg.sv imb_fifo.sv imb_ingest_slice.sv imb_ingest.sv imb_formal_ingest.sv --top imb_formal_ingest
prep -top imb_formal_ingest
# a counterexample trace cannot name bits of the raw round memory until it is mapped to flops
memory_map

[files]
rtl/imb_pkg.sv
rtl/imb_fifo.sv
rtl/imb_ingest_slice.sv
rtl/imb_ingest.sv
dv/formal/imb_formal_ingest.sv
