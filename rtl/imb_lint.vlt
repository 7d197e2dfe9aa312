`verilator_config

// the package carries the whole register map and every limit; each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/imb_pkg.sv"
