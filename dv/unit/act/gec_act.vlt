`verilator_config
// the package serves the whole block, and a unit build uses only part of it
lint_off -rule UNUSEDPARAM -file "*/rtl/gec_pkg.sv"
