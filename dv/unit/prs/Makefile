ROOT   := $(abspath ../../..)
BUILD  ?= $(ROOT)/build/prs
RTL    := $(addprefix $(ROOT)/rtl/,gec_pkg.sv gec_ptb_port.sv gec_ptb.sv gec_prs_stage.sv gec_prs.sv)
include $(ROOT)/dv/unit/prs/params.mk
STAGES ?= $(PRS_STAGES)
SEEDS  ?= $(PRS_SEEDS)

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wno-fatal -j 2 --top-module gec_prs_tb

.PHONY: all lint elab test clean

all: lint elab test

lint:
	for m in gec_prs gec_ptb; do \
	  verilator --lint-only -Wall $(CURDIR)/gec_prs.vlt $(RTL) --top-module $$m || exit 1; \
	  for s in 1 3; do \
	    verilator --lint-only -Wall -GSTAGE_NUM=$$s $(CURDIR)/gec_prs.vlt $(RTL) \
	      --top-module $$m || exit 1; \
	  done; \
	  slang --top $$m $(RTL) || exit 1; \
	done

elab:
	mkdir -p $(BUILD)
	for m in gec_prs gec_ptb; do \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/yosys_$$m.log -p "read_slang -DSYNTHESIS \
	    -GSTAGE_NUM=1 $(RTL) --top $$m; hierarchy -top $$m; proc; check -assert" || exit 1; \
	done

$(BUILD)/s%/Vgec_prs_tb: $(RTL) gec_prs_tb.sv
	mkdir -p $(BUILD)/s$*
	verilator $(VFLAGS) -GSTAGE_NUM=$* --Mdir $(BUILD)/s$* -o Vgec_prs_tb $(RTL) \
	  $(CURDIR)/gec_prs_tb.sv > $(BUILD)/s$*/build.log 2>&1 || (cat $(BUILD)/s$*/build.log; exit 1)

test: $(foreach s,$(STAGES),$(BUILD)/s$(s)/Vgec_prs_tb)
	@pass=0; fail=0; \
	for stages in $(STAGES); do \
	  for seed in $(SEEDS); do \
	    log=$(BUILD)/s$$stages/seed$$seed.log; \
	    if $(BUILD)/s$$stages/Vgec_prs_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	         > $$log 2>&1 && grep -qx PASS $$log && ! grep -q 'ERROR\|%Error' $$log; then \
	      pass=$$((pass + 1)); echo "PASS gec_prs stages $$stages seed $$seed"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL gec_prs stages $$stages seed $$seed ($$log)"; \
	    fi; \
	  done; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

clean:
	rm -rf $(BUILD)
