# seeds and run length of the gec_act testbench, also read by dv/coverage.mk
ACT_SEEDS  := 1 2 3 4 5
ACT_CYCLES := 4000
