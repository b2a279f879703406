`verilator_config
// the package serves the whole scanner, and a unit build uses only part of it
lint_off -rule UNUSEDPARAM -file "*/rtl/gec_pss_pkg.sv"
no_inline -module "gec_pss_cmp_sig"
