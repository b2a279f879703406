# seeds of the gec_out testbench, also read by dv/coverage.mk
OUT_SEEDS := 1 2 3
