SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DEFAULT_GOAL := lint

TOP := gec_top
FILELIST := rtl/gec.f
WAIVERS := rtl/gec.vlt
OUT := build/infra

# reduced build used by the top-level tests
REDUCED_PAR ?= $(or $(TB_SMALL_PAR),-GSTAGE_NUM=4 -GJT_NUM=16 -GUC_NUM=16 -GCRIT_PER_BANK=4 -GRULE_NUM=16)

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) $(wildcard $(WAIVERS)) -f $(FILELIST)
SLANG_LINT := slang --quiet --top $(TOP) -Werror -f $(FILELIST)

# payload signature scanner
PSS_TOP := gec_pss_top
PSS_FILELIST := rtl/gec_pss.f
PSS_REDUCED_PAR := -GSIG_NUM=8
PSS_VERILATOR_LINT := verilator --lint-only -Wall --top-module $(PSS_TOP) $(wildcard $(WAIVERS)) -f $(PSS_FILELIST)
PSS_SLANG_LINT := slang --quiet --top $(PSS_TOP) -Werror -f $(PSS_FILELIST)

MODELS := gec_cmd gec_lane gec_cnt
MODEL_TIMEOUT := 300

SYNTH_UNITS ?= gec_ing gec_parse gec_crt gec_rul gec_act gec_out gec_csr \
               gec_pss_ing gec_pss_tbl gec_pss_cmp gec_pss_acc gec_pss_out gec_pss_csr
PNR_UNITS ?= gec_act gec_csr gec_crt_bank

.PHONY: lint elab test model synth pnr gls formal mutants clean pss-lint pss-elab

lint:
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) $(REDUCED_PAR)
	$(SLANG_LINT)
	$(SLANG_LINT) $(REDUCED_PAR)
	@echo "lint passed"

pss-lint:
	$(PSS_VERILATOR_LINT)
	$(PSS_VERILATOR_LINT) $(PSS_REDUCED_PAR)
	$(PSS_SLANG_LINT)
	$(PSS_SLANG_LINT) $(PSS_REDUCED_PAR)
	@echo "pss-lint passed"

elab:
	mkdir -p $(OUT)/elab
	TMPDIR=/tmp ELAB_TOP=$(TOP) ELAB_FILELIST=$(FILELIST) ELAB_OUT=$(OUT)/elab \
	  yosys -q -l $(OUT)/elab/yosys.log -c syn/elab.tcl
	@echo "elab passed"

pss-elab:
	mkdir -p $(OUT)/pss_elab
	TMPDIR=/tmp ELAB_TOP=$(PSS_TOP) ELAB_FILELIST=$(PSS_FILELIST) ELAB_OUT=$(OUT)/pss_elab \
	  yosys -q -l $(OUT)/pss_elab/yosys.log -c syn/elab.tcl
	@echo "pss-elab passed"

-include dv/tests.mk
-include dv/pss/tests.mk
-include dv/mutants/mutants.mk
-include dv/formal/formal.mk
-include dv/coverage.mk
-include dv/pss/coverage.mk

ifeq ($(wildcard dv/tests.mk),)
test:
	@echo "dv/tests.mk is missing, no tests to run"
	@exit 1
endif

model: $(MODELS:%=model-%)
	@echo "model passed"

model-%: dv/model/%.m
	mkdir -p $(OUT)/model
	rumur --deadlock-detection stuck --output $(OUT)/model/$*.c $<
	cc -O2 -mcx16 -o $(OUT)/model/$* $(OUT)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(OUT)/model/$* >$(OUT)/model/$*.log 2>&1 \
	  || { grep -v 'states explored' $(OUT)/model/$*.log | tail -n 60; echo "$*: model failed"; exit 1; }
	grep -q 'No error found' $(OUT)/model/$*.log
	@grep -E 'states, .* rules fired' $(OUT)/model/$*.log | sed 's/^\s*/$*: /'

synth: $(SYNTH_UNITS:%=synth-%)
	cat $(SYNTH_UNITS:%=$(OUT)/synth/%/summary.txt) >$(OUT)/synth/summary.txt

synth-%: syn/%/config.mk syn/constraint.sdc
	syn/synth.sh $*

pnr: $(PNR_UNITS:%=pnr-%)
	$(MAKE) gls

pnr-%: syn/%/config.mk syn/constraint.sdc
	syn/pnr.sh $*

gls:
	syn/gls.sh

clean:
	rm -rf build
