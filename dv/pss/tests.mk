# scanner top-level tests, built with verilator into build/pss_tb

PSS_TB_DIR     := build/pss_tb
PSS_TB_BUILDS  := full
PSS_TB_PAR_full :=
PSS_TB_SRC     := -f rtl/gec_pss.f dv/pss/env/gec_pss_env_pkg.sv dv/pss/tb/gec_pss_tb_pkg.sv \
                  dv/pss/tests/gec_pss_tests_pkg.sv dv/pss/tb/gec_pss_tb.sv
PSS_TB_DEPS    := rtl/gec_pss.f $(wildcard rtl/*.sv) dv/pss/env/gec_pss_env_pkg.sv \
                  dv/pss/tb/gec_pss_tb_pkg.sv dv/pss/tests/gec_pss_tests_pkg.sv dv/pss/tb/gec_pss_tb.sv
PSS_TB_JOBS    ?= 4
PSS_TB_TIMEOUT ?= 900
PSS_TB_VFLAGS  := --binary --timing --timescale 1ns/1ps --assert --x-initial unique --x-assign unique \
                  -Wno-fatal -Wno-lint -Wno-style --top-module gec_pss_tb -y rtl \
                  -CFLAGS -O1 -j $(PSS_TB_JOBS)

# Assertion failures do not stop a test, so that its log shows every fault, and
# any of them fails it.

# test name, build, seed, plusargs; the longest runs first
PSS_TB_TESTS := \
	target_mix:full:101:+FRAMES=4000 \
	target_64b:full:102:+FRAMES=20000 \
	target_commit:full:103:+COMMITS=100 \
	backpressure:full:104 \
	random:full:105:+FRAMES=2000 \
	ps1_five:full:106 \
	ps2_epoch:full:107 \
	ps3_timeout:full:108 \
	ps4_window:full:109 \
	slverr:full:110 \
	scan_enable:full:111 \
	nocase:full:112 \
	stats_irq:full:113 \
	bus_rules:full:114 \
	burst4:full:115 \
	reset_mid:full:116 \
	reset_commit:full:117 \
	reset_first:full:118 \
	std_payloads:full:119 \
	smoke:full:120

# the full-size targets, outside CI. The 200,000 mixed frames run as eight
# seeds of 25,000 side by side, because one run takes hours.
PSS_TB_LONG_TESTS := \
	target_mix:full:301:+FRAMES=25000 \
	target_mix:full:302:+FRAMES=25000 \
	target_mix:full:303:+FRAMES=25000 \
	target_mix:full:304:+FRAMES=25000 \
	target_mix:full:305:+FRAMES=25000 \
	target_mix:full:306:+FRAMES=25000 \
	target_mix:full:307:+FRAMES=25000 \
	target_mix:full:308:+FRAMES=25000 \
	target_64b:full:202:+FRAMES=200000 \
	target_commit:full:203:+COMMITS=1000

$(PSS_TB_DIR)/%/Vgec_pss_tb: $(PSS_TB_DEPS)
	mkdir -p $(PSS_TB_DIR)
	verilator $(PSS_TB_VFLAGS) $(PSS_TB_PAR_$*) -Mdir $(PSS_TB_DIR)/$* $(PSS_TB_SRC) \
	  >$(PSS_TB_DIR)/build_$*.log 2>&1 \
	  || { rm -f $@; tail -n 30 $(PSS_TB_DIR)/build_$*.log; exit 1; }

$(PSS_TB_DIR)/std/pss_std.txt: $(wildcard dv/pss/scripts/gen_pss_cases.py) $(wildcard dv/pss/tests/cases/*.py)
	mkdir -p $(PSS_TB_DIR)/logs
	rm -rf $(PSS_TB_DIR)/std
	python3 dv/pss/scripts/gen_pss_cases.py --out $(PSS_TB_DIR)/std >$(PSS_TB_DIR)/logs/gen_std.log 2>&1 \
	  || { rm -f $@; exit 1; }

# builds and the standard cases in parallel, then the tests in parallel
.PHONY: pss-test pss-test-long pss-tb-prep
pss-tb-prep:
	@mkdir -p $(PSS_TB_DIR)/logs
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j 2 \
	  $(PSS_TB_BUILDS:%=$(PSS_TB_DIR)/%/Vgec_pss_tb) $(PSS_TB_DIR)/std/pss_std.txt \
	  >$(PSS_TB_DIR)/logs/prep.log 2>&1 || true

pss-test: pss-tb-prep
	@dv/pss/tests/run.sh $(PSS_TB_DIR) $(PSS_TB_JOBS) $(PSS_TB_TIMEOUT) $(PSS_TB_TESTS)

pss-test-long: pss-tb-prep
	@dv/pss/tests/run.sh $(PSS_TB_DIR) 8 14400 $(PSS_TB_LONG_TESTS)
