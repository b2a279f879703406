# top-level tests, built with verilator into build/tb

TB_DIR       := build/tb
TB_SMALL_PAR := -GSTAGE_NUM=4 -GJT_NUM=16 -GUC_NUM=16 -GCRIT_PER_BANK=4 -GRULE_NUM=16
TB_FULL_PAR  :=
TB_SRC       := -f rtl/gec.f dv/env/gec_env_pkg.sv dv/tb/gec_tb_pkg.sv dv/tests/gec_tests_pkg.sv dv/tb/gec_tb.sv
TB_DEPS      := rtl/gec.f $(wildcard rtl/*.sv) dv/env/gec_env_pkg.sv dv/tb/gec_tb_pkg.sv \
                dv/tests/gec_tests_pkg.sv dv/tb/gec_tb.sv
TB_VFLAGS    := --binary --timing --timescale 1ns/1ps --assert --x-initial unique --x-assign unique \
                -Wno-fatal -Wno-lint -Wno-style --top-module gec_tb -y rtl \
                -CFLAGS -O1 -j 2

# Assertion failures do not stop a test, so that its log shows every fault, and
# any of them fails it.

# test name, build, seed
TB_TESTS := \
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
	std_stacks:full:18

$(TB_DIR)/small/Vgec_tb: $(TB_DEPS)
	verilator $(TB_VFLAGS) $(TB_SMALL_PAR) -Mdir $(TB_DIR)/small $(TB_SRC) >$(TB_DIR)/build_small.log 2>&1 \
	  || { tail -n 30 $(TB_DIR)/build_small.log; exit 1; }

$(TB_DIR)/full/Vgec_tb: $(TB_DEPS)
	verilator $(TB_VFLAGS) $(TB_FULL_PAR) -Mdir $(TB_DIR)/full $(TB_SRC) >$(TB_DIR)/build_full.log 2>&1 \
	  || { tail -n 30 $(TB_DIR)/build_full.log; exit 1; }

$(TB_DIR)/.dir:
	mkdir -p $(TB_DIR)/logs
	touch $@

.PHONY: test
test: $(TB_DIR)/.dir
	@pass=0; fail=0; known=0; \
	$(MAKE) --no-print-directory $(TB_DIR)/small/Vgec_tb && small=1 || small=0; \
	$(MAKE) --no-print-directory $(TB_DIR)/full/Vgec_tb && full=1 || full=0; \
	rm -rf $(TB_DIR)/std; \
	python3 dv/scripts/gen_std_cases.py --out $(TB_DIR)/std >$(TB_DIR)/logs/gen_std.log 2>&1 && std=1 || std=0; \
	for t in $(TB_TESTS); do \
	  name=$${t%%:*}; rest=$${t#*:}; build=$${rest%%:*}; seed=$${rest#*:}; \
	  log=$(TB_DIR)/logs/$$name-$$build.log; ok=0; \
	  if [ $$build = small ] && [ $$small = 0 ]; then echo "build failed" >$$log; \
	  elif [ $$build = full ] && [ $$full = 0 ]; then echo "build failed" >$$log; \
	  elif [ $$name = std_stacks ] && [ $$std = 0 ]; then cp $(TB_DIR)/logs/gen_std.log $$log; \
	  elif timeout 900 $(TB_DIR)/$$build/Vgec_tb +TEST=$$name +SEED=$$seed +STD_DIR=$(TB_DIR)/std \
	      +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+error+limit+1000000 >$$log 2>&1 \
	      && grep -q "^TEST $$name PASS" $$log && ! grep -q "%Error" $$log; then ok=1; fi; \
	  if [ $$ok = 1 ]; then pass=$$((pass+1)); echo "PASS  $$name ($$build)"; \
	  elif grep -q "^$$name " dv/known_issues.txt 2>/dev/null; then known=$$((known+1)); \
	    echo "KNOWN $$name ($$build) failed, listed in dv/known_issues.txt, log $$log"; \
	  else fail=$$((fail+1)); echo "FAIL  $$name ($$build), log $$log"; fi; \
	done; \
	[ $$known = 0 ] || echo "$$known known issues failed as listed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail = 0 ]
