`verilator_config

// gec_pss_pkg holds the sizes of every scanner unit and of the register map, and the
// ingress reads only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/gec_pss_pkg.sv"
