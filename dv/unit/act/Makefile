ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/act
RTL   := $(addprefix $(ROOT)/rtl/,gec_pkg.sv gec_ram_sp.sv gec_ram_1r1w.sv \
           gec_act_table.sv gec_act_cnt.sv gec_act.sv)
SEEDS ?= 1 2 3 4 5
CYCLES ?= 4000

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wno-fatal -j 2 --top-module gec_act_tb

.PHONY: all lint test clean

all: lint test

lint:
	verilator --lint-only -Wall $(CURDIR)/gec_act.vlt $(RTL) --top-module gec_act
	slang --top gec_act $(RTL)

$(BUILD)/Vgec_act_tb: $(RTL) gec_act_tb.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) --Mdir $(BUILD) -o Vgec_act_tb $(RTL) $(CURDIR)/gec_act_tb.sv \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

test: $(BUILD)/Vgec_act_tb
	@pass=0; fail=0; \
	for seed in $(SEEDS); do \
	  if $(BUILD)/Vgec_act_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	       +seed=$$seed +cycles=$(CYCLES) > $(BUILD)/seed$$seed.log 2>&1 && \
	     grep -q '^PASS$$' $(BUILD)/seed$$seed.log; then \
	    pass=$$((pass + 1)); echo "PASS gec_act seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL gec_act seed $$seed ($(BUILD)/seed$$seed.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

clean:
	rm -rf $(BUILD)
