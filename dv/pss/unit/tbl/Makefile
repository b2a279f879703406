ROOT    := $(abspath ../../../..)
BUILD   := $(ROOT)/build/pss_tbl
RTL     := $(addprefix $(ROOT)/rtl/,gec_pss_pkg.sv gec_pss_tbl.sv gec_pss_csr.sv)
TB      := $(CURDIR)/gec_pss_tbl_tb.sv
WAIVERS := $(CURDIR)/gec_pss_tbl.vlt
SEEDS   ?= 1 2 3
CYCLES  ?= 40000
SMALL   := 5

# the unrolled table logic makes large C++ and the runs are short, so it is compiled without optimization
VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wno-fatal -j 2 --top-module gec_pss_tbl_tb \
          --output-split 20000 --output-split-cfuncs 2000 \
          -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

.PHONY: all lint elab test test-full test-small clean

all: lint elab test

lint:
	verilator --lint-only -Wall $(WAIVERS) $(RTL) --top-module gec_pss_tbl
	verilator --lint-only -Wall $(WAIVERS) $(RTL) --top-module gec_pss_tbl -GSIG_NUM=$(SMALL)
	verilator --lint-only -Wall $(WAIVERS) $(RTL) --top-module gec_pss_csr
	verilator --lint-only -Wall --timing $(WAIVERS) $(RTL) $(TB) --top-module gec_pss_tbl_tb
	slang --quiet -Werror --top gec_pss_tbl $(RTL)
	slang --quiet -Werror --top gec_pss_tbl -G SIG_NUM=$(SMALL) $(RTL)
	slang --quiet -Werror --top gec_pss_csr $(RTL)
	slang --quiet -Werror --top gec_pss_tbl_tb $(RTL) $(TB)

# yosys read of each unit, no latch, loop, undriven net or inferred memory
elab:
	@set -e; for unit in gec_pss_tbl gec_pss_csr; do \
	  mkdir -p $(BUILD)/elab/$$unit; \
	  printf '%s\n' $(ROOT)/rtl/gec_pss_pkg.sv $(ROOT)/rtl/$$unit.sv > $(BUILD)/elab/$$unit/files.f; \
	  TMPDIR=/tmp ELAB_TOP=$$unit ELAB_FILELIST=$(BUILD)/elab/$$unit/files.f ELAB_OUT=$(BUILD)/elab/$$unit \
	    yosys -q -l $(BUILD)/elab/$$unit/yosys.log -c $(ROOT)/syn/elab.tcl; \
	  echo "PASS elab $$unit"; \
	done

# $(1) build name, $(2) extra verilator arguments
define tb_build
$(BUILD)/$(1)/Vgec_pss_tbl_tb: $(RTL) $(TB) $(WAIVERS)
	mkdir -p $(BUILD)/$(1)
	verilator $(VFLAGS) $(2) $(WAIVERS) --Mdir $(BUILD)/$(1) -o Vgec_pss_tbl_tb $(RTL) $(TB) \
	  > $(BUILD)/$(1)/build.log 2>&1 || (tail -30 $(BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call tb_build,full,))
$(eval $(call tb_build,small,-GSIG_NUM=$(SMALL)))

# $(1) build name
define run_seeds
	@pass=0; fail=0; \
	for seed in $(SEEDS); do \
	  if $(BUILD)/$(1)/Vgec_pss_tbl_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	       +seed=$$seed +cycles=$(CYCLES) > $(BUILD)/$(1)/seed$$seed.log 2>&1 && \
	     grep -qx PASS $(BUILD)/$(1)/seed$$seed.log; then \
	    pass=$$((pass + 1)); echo "PASS gec_pss_tbl $(1) seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL gec_pss_tbl $(1) seed $$seed ($(BUILD)/$(1)/seed$$seed.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

test: test-full test-small

test-full: $(BUILD)/full/Vgec_pss_tbl_tb
	$(call run_seeds,full)

test-small: $(BUILD)/small/Vgec_pss_tbl_tb
	$(call run_seeds,small)

clean:
	rm -rf $(BUILD)/full $(BUILD)/small $(BUILD)/elab
