# stage counts and seeds of the gec_prs testbench, also read by dv/coverage.mk
PRS_STAGES := 10 3 1
PRS_SEEDS  := 1 2 3
