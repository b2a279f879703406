`verilator_config

// gec_pkg holds sizes for the testbench and the register header as well, so
// some package constants are not read by any RTL unit.
lint_off -rule UNUSEDPARAM -file "*rtl/gec_pkg.sv"

// gec_pss_pkg likewise holds the register map and the sizes of every scanner
// unit for the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/gec_pss_pkg.sv"
