`verilator_config

// gec_pkg holds sizes for the testbench and the register header as well, so
// some package constants are not read by any RTL unit.
lint_off -rule UNUSEDPARAM -file "*rtl/gec_pkg.sv"
