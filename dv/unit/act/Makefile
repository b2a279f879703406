ROOT        := $(abspath ../../..)
BUILD       := $(ROOT)/build/act
MACRO_BUILD := $(ROOT)/build/act_macro
RTL         := $(addprefix $(ROOT)/rtl/,gec_pkg.sv gec_ram_sp.sv gec_ram_1r1w.sv \
                 gec_act_table.sv gec_act_cnt.sv gec_act.sv)
MODELS      := $(addprefix $(ROOT)/dv/macros/,fakeram_256x64.sv fakeregfile_128x64.sv)
include $(ROOT)/dv/unit/act/params.mk
SEEDS       ?= $(ACT_SEEDS)
CYCLES      ?= $(ACT_CYCLES)

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wno-fatal -j 2 --top-module gec_act_tb

.PHONY: all lint test test-macro clean

all: lint test test-macro

lint:
	verilator --lint-only -Wall $(CURDIR)/gec_act.vlt $(RTL) --top-module gec_act
	slang --top gec_act $(RTL)
	verilator --lint-only -Wall +define+GEC_ASAP7_MACROS $(CURDIR)/gec_act.vlt $(MODELS) $(RTL) \
	  --top-module gec_act
	slang -DGEC_ASAP7_MACROS --top gec_act $(MODELS) $(RTL)

$(BUILD)/Vgec_act_tb: $(RTL) gec_act_tb.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) -o Vgec_act_tb $(RTL) $(CURDIR)/gec_act_tb.sv \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# seeds of one build, $(1) the build folder and $(2) the name in the results
define run_seeds
	@pass=0; fail=0; \
	for seed in $(SEEDS); do \
	  if $(1)/Vgec_act_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	       +seed=$$seed +cycles=$(CYCLES) > $(1)/seed$$seed.log 2>&1 && \
	     grep -q '^PASS$$' $(1)/seed$$seed.log; then \
	    pass=$$((pass + 1)); echo "PASS $(2) seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL $(2) seed $$seed ($(1)/seed$$seed.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
endef

test: $(BUILD)/Vgec_act_tb
	$(call run_seeds,$(BUILD),gec_act)

# the RAM wrappers on the ASAP7 macro models
$(MACRO_BUILD)/Vgec_act_tb: $(RTL) $(MODELS) gec_act_tb.sv
	mkdir -p $(MACRO_BUILD)
	verilator $(VFLAGS) +define+GEC_ASAP7_MACROS --Mdir $(MACRO_BUILD) -o Vgec_act_tb \
	  $(MODELS) $(RTL) $(CURDIR)/gec_act_tb.sv \
	  > $(MACRO_BUILD)/build.log 2>&1 || (cat $(MACRO_BUILD)/build.log; exit 1)

test-macro: $(MACRO_BUILD)/Vgec_act_tb
	$(call run_seeds,$(MACRO_BUILD),gec_act macro)

clean:
	rm -rf $(BUILD) $(MACRO_BUILD)
