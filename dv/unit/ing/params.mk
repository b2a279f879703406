# tests and seeds of the gec_ing testbench, read by run.sh and dv/coverage.mk
ING_TESTS := 0 1 2
ING_SEEDS := 1 2 3
