# top-level tests, built with verilator into build/tb, one build per parameter set

TB_DIR       := build/tb
TB_SMALL_PAR := -GSTAGE_NUM=4 -GJT_NUM=16 -GUC_NUM=16 -GCRIT_PER_BANK=4 -GRULE_NUM=16
TB_FULL_PAR  :=
TB_HQ64_PAR  := -GHQ_NUM=64 -GJT_NUM=16 -GUC_NUM=16 -GCRIT_PER_BANK=4 -GRULE_NUM=16
TB_BUILDS    := small full hq64
TB_SRC       := -f rtl/gec.f dv/env/gec_env_pkg.sv dv/tb/gec_tb_pkg.sv dv/tests/gec_tests_pkg.sv \
                dv/tests/gec_sys_tests_pkg.sv dv/tb/gec_tb.sv
TB_DEPS      := rtl/gec.f $(wildcard rtl/*.sv) dv/env/gec_env_pkg.sv dv/tb/gec_tb_pkg.sv \
                dv/tests/gec_tests_pkg.sv dv/tests/gec_sys_tests_pkg.sv dv/tb/gec_tb.sv
TB_JOBS      ?= $(shell nproc)
TB_TIMEOUT   ?= 900
TB_VFLAGS    := --binary --timing --timescale 1ns/1ps --assert --x-initial unique --x-assign unique \
                -Wno-fatal -Wno-lint -Wno-style --top-module gec_tb -y rtl \
                -CFLAGS -O1 -j $(TB_JOBS)

# Assertion failures do not stop a test, so that its log shows every fault, and
# any of them fails it.

# test name, build, seed; the longest runs first, so that they overlap the rest
TB_TESTS := \
	target_counters:full:38 \
	target_counters:small:21 \
	target_64b:full:19 \
	target_mix:full:20:+FRAMES=20000 \
	stall_loss:full:36 \
	stall_cmd:full:37 \
	stall_edge:full:35 \
	stall_beat:full:40 \
	reset_drain:full:41 \
	stall_short:full:39 \
	smoke:small:1 \
	random:small:2 \
	burst4:small:3 \
	inband:small:4 \
	stage_next:small:5 \
	slverr:small:6 \
	backpressure:small:7 \
	counters:small:8 \
	jumbo:small:9 \
	cnt_reset:small:10 \
	reset_mid:small:11 \
	dflt_split:small:12 \
	dflt_stall:small:13 \
	tcp_doff:small:14 \
	frag_rsvd:small:15 \
	crit_unwritten:small:16 \
	random:full:17 \
	std_stacks:full:18 \
	stats_irq:small:22 \
	reset_first:small:23 \
	reset_cmd:small:24 \
	reset_bp:small:25 \
	inband:full:26 \
	burst4:full:27 \
	age_limit:hq64:28 \
	capture_late:small:29 \
	ready_five:small:42 \
	ready_five:full:43 \
	backpressure:full:30 \
	counters:full:31 \
	reset_mid:full:32 \
	dflt_split:full:33 \
	cnt_reset:full:34

# the full-length mix, outside CI
TB_LONG_TESTS := target_mix:full:20

TB_PAR_small := $(TB_SMALL_PAR)
TB_PAR_full  := $(TB_FULL_PAR)
TB_PAR_hq64  := $(TB_HQ64_PAR)

$(TB_DIR)/%/Vgec_tb: $(TB_DEPS)
	mkdir -p $(TB_DIR)
	verilator $(TB_VFLAGS) $(TB_PAR_$*) -Mdir $(TB_DIR)/$* $(TB_SRC) >$(TB_DIR)/build_$*.log 2>&1 \
	  || { rm -f $@; tail -n 30 $(TB_DIR)/build_$*.log; exit 1; }

$(TB_DIR)/std/std.prog: dv/scripts/gen_std_cases.py $(wildcard dv/tests/cases/*.py)
	mkdir -p $(TB_DIR)/logs
	rm -rf $(TB_DIR)/std
	python3 dv/scripts/gen_std_cases.py --out $(TB_DIR)/std >$(TB_DIR)/logs/gen_std.log 2>&1 \
	  || { rm -f $@; exit 1; }

# builds and the standard cases in parallel, then the tests in parallel
.PHONY: test test-long tb-prep
tb-prep:
	@mkdir -p $(TB_DIR)/logs
	@$(MAKE) --no-print-directory -k -j 4 $(TB_BUILDS:%=$(TB_DIR)/%/Vgec_tb) $(TB_DIR)/std/std.prog \
	  >$(TB_DIR)/logs/prep.log 2>&1 || true

test: tb-prep
	@dv/tests/run.sh $(TB_DIR) $(TB_JOBS) $(TB_TIMEOUT) $(TB_TESTS)

test-long: tb-prep
	@dv/tests/run.sh $(TB_DIR) $(TB_JOBS) 3600 $(TB_LONG_TESTS)
