[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DIMB_SMALL imb_pkg.sv imb_fifo.sv imb_decision.sv imb_formal_decision_order.sv --top imb_formal_decision_order
prep -top imb_formal_decision_order

[files]
rtl/imb_pkg.sv
rtl/imb_fifo.sv
rtl/imb_decision.sv
dv/formal/imb_formal_decision_order.sv
