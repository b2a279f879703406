ROOT  := $(abspath ../../../..)
BUILD := $(ROOT)/build/pss_cmp
RTL   := $(addprefix $(ROOT)/rtl/,gec_pss_pkg.sv gec_pss_cmp_sig.sv gec_pss_cmp.sv)
VLT   := $(CURDIR)/gec_pss_cmp.vlt
TB    := $(CURDIR)/gec_pss_cmp_tb.sv
SEEDS ?= 1 2 3
JOBS  ?= 2

# full table and a reduced one whose unused entries hold live signatures
BUILDS      := full small
PAR_full    :=
PAR_small   := -GSIG_NUM=5
SEEDS_full  := $(SEEDS)
SEEDS_small := 1

# Loops stay loops rather than being unrolled, and every signature shares one
# model class. Unrolled and inlined, even the reduced build gave 35 MB of C++
# that took over five minutes to compile.
VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wall -Wno-fatal --top-module gec_pss_cmp_tb \
          --unroll-count 8 --output-split 20000 -j $(JOBS) -CFLAGS -O1

.PHONY: all lint test clean

all: lint test

lint:
	verilator --lint-only -Wall $(VLT) $(RTL) --top-module gec_pss_cmp
	verilator --lint-only -Wall $(VLT) $(RTL) --top-module gec_pss_cmp $(PAR_small)
	verilator --lint-only -Wall --timing $(VLT) $(RTL) $(TB) --top-module gec_pss_cmp_tb
	slang --quiet -Werror --top gec_pss_cmp $(RTL)
	slang --quiet -Werror --top gec_pss_cmp -G SIG_NUM=5 $(RTL)
	slang --quiet -Werror --top gec_pss_cmp_tb $(RTL) $(TB)
	@echo "lint passed"

# $(1) build name
define tb_build
$(BUILD)/$(1)/Vgec_pss_cmp_tb: $(RTL) $(TB) $(VLT)
	mkdir -p $(BUILD)/$(1)
	verilator $(VFLAGS) $(PAR_$(1)) $(VLT) --Mdir $(BUILD)/$(1) -o Vgec_pss_cmp_tb $(RTL) $(TB) \
	  > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
endef
$(foreach build,$(BUILDS),$(eval $(call tb_build,$(build))))

test: $(BUILDS:%=$(BUILD)/%/Vgec_pss_cmp_tb)
	@fail=0; \
	for build in $(BUILDS); do \
	  case $$build in full) seeds="$(SEEDS_full)";; *) seeds="$(SEEDS_small)";; esac; \
	  for seed in $$seeds; do \
	    log=$(BUILD)/$$build/seed$$seed.log; \
	    if $(BUILD)/$$build/Vgec_pss_cmp_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	         +seed=$$seed > $$log 2>&1 && grep -qx PASS $$log; then \
	      echo "PASS gec_pss_cmp $$build seed $$seed"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL gec_pss_cmp $$build seed $$seed ($$log)"; \
	    fi; \
	  done; \
	done; \
	if [ $$fail -eq 0 ]; then echo PASS; else echo FAIL; exit 1; fi

clean:
	rm -rf $(BUILD)
