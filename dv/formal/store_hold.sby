[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DIMB_SMALL imb_pkg.sv imb_ram_1p.sv imb_benes.sv imb_commit_check.sv imb_store_table.sv imb_store_fields.sv imb_store_access.sv imb_store_banks.sv imb_code_store.sv imb_formal_store_hold.sv --top imb_formal_store_hold
prep -top imb_formal_store_hold

[files]
rtl/imb_pkg.sv
rtl/imb_ram_1p.sv
rtl/imb_benes.sv
rtl/imb_commit_check.sv
rtl/imb_store_table.sv
rtl/imb_store_fields.sv
rtl/imb_store_access.sv
rtl/imb_store_banks.sv
rtl/imb_code_store.sv
dv/formal/imb_formal_store_hold.sv
