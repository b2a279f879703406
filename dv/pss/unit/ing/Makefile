ROOT   := $(abspath ../../../..)
BUILD  := $(ROOT)/build/pss_ing
RTL    := $(addprefix $(ROOT)/rtl/,gec_pss_pkg.sv gec_pss_ing.sv)
WAIVER := $(CURDIR)/gec_pss_ing.vlt
TB     := $(CURDIR)/gec_pss_ing_tb.sv
SEEDS  ?= 1 2 3 4
CYCLES ?= 100000

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wall -Wno-fatal -j 2 --top-module gec_pss_ing_tb

.PHONY: all lint elab test test-netlist clean

all: lint elab test

lint:
	verilator --lint-only -Wall $(WAIVER) $(RTL) --top-module gec_pss_ing
	verilator --lint-only -Wall --timing $(WAIVER) $(RTL) $(TB) --top-module gec_pss_ing_tb
	slang --quiet -Werror --top gec_pss_ing $(RTL)
	slang --quiet -Werror --top gec_pss_ing_tb $(RTL) $(TB)

elab:
	mkdir -p $(BUILD)/elab
	printf '%s\n' $(RTL) > $(BUILD)/elab/gec_pss_ing.f
	TMPDIR=/tmp ELAB_TOP=gec_pss_ing ELAB_FILELIST=$(BUILD)/elab/gec_pss_ing.f \
	  ELAB_OUT=$(BUILD)/elab yosys -q -l $(BUILD)/elab/yosys.log -c $(ROOT)/syn/elab.tcl

$(BUILD)/Vgec_pss_ing_tb: $(RTL) $(TB) $(WAIVER)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(WAIVER) --Mdir $(BUILD) -o Vgec_pss_ing_tb $(RTL) $(TB) \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

# every seed starts from random flop contents, and an assertion that fails stops nothing
# but fails the seed
test: $(BUILD)/Vgec_pss_ing_tb
	@pass=0; fail=0; \
	for seed in $(SEEDS); do \
	  if $(BUILD)/Vgec_pss_ing_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	       +verilator+error+limit+100 +verilator+quiet +seed=$$seed +cycles=$(CYCLES) \
	       > $(BUILD)/seed$$seed.log 2>&1 && \
	     grep -q '^PASS$$' $(BUILD)/seed$$seed.log && \
	     ! grep -q 'Assertion failed' $(BUILD)/seed$$seed.log; then \
	    pass=$$((pass + 1)); echo "PASS gec_pss_ing seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL gec_pss_ing seed $$seed ($(BUILD)/seed$$seed.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# The same testbench on a generic Yosys netlist of the unit, which reads an
# index past the end of a vector as undefined where Verilator wraps it.
NET_VFLAGS := --binary --timing --x-initial unique --x-assign unique --timescale 1ns/1ps \
              -Wno-fatal -Wno-lint -Wno-style -j 2 --top-module gec_pss_ing_tb

$(BUILD)/net/gec_pss_ing_net.v: $(RTL)
	mkdir -p $(BUILD)/net
	TMPDIR=/tmp yosys -q -l $(BUILD)/net/yosys.log -p "read_slang --top gec_pss_ing $(RTL); \
	  synth -flatten -top gec_pss_ing; opt_clean; write_verilog -noattr $@"

$(BUILD)/net/Vgec_pss_ing_tb: $(BUILD)/net/gec_pss_ing_net.v $(TB) $(WAIVER)
	verilator $(NET_VFLAGS) $(WAIVER) --Mdir $(BUILD)/net -o Vgec_pss_ing_tb \
	  $(ROOT)/rtl/gec_pss_pkg.sv $(BUILD)/net/gec_pss_ing_net.v $(TB) \
	  > $(BUILD)/net/build.log 2>&1 || (cat $(BUILD)/net/build.log; exit 1)

test-netlist: $(BUILD)/net/Vgec_pss_ing_tb
	@fail=0; \
	for seed in $(SEEDS); do \
	  if $(BUILD)/net/Vgec_pss_ing_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	       +verilator+error+limit+100 +verilator+quiet +seed=$$seed +cycles=$(CYCLES) \
	       > $(BUILD)/net/seed$$seed.log 2>&1 && grep -q '^PASS$$' $(BUILD)/net/seed$$seed.log; then \
	    echo "PASS gec_pss_ing netlist seed $$seed"; \
	  else \
	    fail=$$((fail + 1)); echo "FAIL gec_pss_ing netlist seed $$seed ($(BUILD)/net/seed$$seed.log)"; \
	  fi; \
	done; \
	test $$fail -eq 0

clean:
	rm -rf $(BUILD)
