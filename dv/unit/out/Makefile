ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/out
RTL   := $(addprefix $(ROOT)/rtl/,gec_pkg.sv gec_out_fifo.sv gec_out.sv)
SEEDS ?= 1 2 3

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wall -Wno-fatal --top-module gec_out_tb

.PHONY: all lint elab test clean

all: lint elab test

lint:
	verilator --lint-only -Wall $(ROOT)/rtl/gec.vlt $(RTL) --top-module gec_out
	verilator --lint-only -Wall --timing $(ROOT)/rtl/gec.vlt $(RTL) $(CURDIR)/gec_out_tb.sv \
	  --top-module gec_out_tb
	slang --top gec_out $(RTL)
	slang --top gec_out_tb $(RTL) $(CURDIR)/gec_out_tb.sv

elab:
	mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab.log -p "read_slang -DSYNTHESIS $(RTL) --top gec_out; \
	  hierarchy -top gec_out; proc; check -assert; memory -nomap; select -assert-none t:\$$mem_v2"

$(BUILD)/Vgec_out_tb: $(RTL) gec_out_tb.sv
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(ROOT)/rtl/gec.vlt --Mdir $(BUILD) -o Vgec_out_tb $(RTL) \
	  $(CURDIR)/gec_out_tb.sv > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

test: $(BUILD)/Vgec_out_tb
	@pass=0; fail=0; \
	for seed in $(SEEDS); do \
	  if $(BUILD)/Vgec_out_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	       > $(BUILD)/seed$$seed.log 2>&1 && \
	     grep -q '^PASS' $(BUILD)/seed$$seed.log; then \
	    pass=$$((pass + 1)); echo "PASS gec_out seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL gec_out seed $$seed ($(BUILD)/seed$$seed.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

clean:
	rm -rf $(BUILD)/Vgec_out_tb $(BUILD)/*.cpp $(BUILD)/*.h $(BUILD)/*.mk $(BUILD)/*.o
