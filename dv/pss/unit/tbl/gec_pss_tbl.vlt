`verilator_config

// the package serves the whole scanner, and a unit build reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/gec_pss_pkg.sv"

// the testbench drives its stand-ins with blocking code at the falling edge,
// starts its variables from declared values and decodes whole words in its model
lint_off -rule BLKSEQ -file "*/gec_pss_tbl_tb.sv"
lint_off -rule PROCASSINIT -file "*/gec_pss_tbl_tb.sv"
lint_off -rule UNUSEDSIGNAL -file "*/gec_pss_tbl_tb.sv"

// the testbench preloads statistics with force and release to reach the high word
lint_off -rule MULTIDRIVEN -file "*rtl/gec_pss_csr.sv" -match "*stat_r*"
