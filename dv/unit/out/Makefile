ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/out
RTL   := $(addprefix $(ROOT)/rtl/,gec_pkg.sv gec_ram_1r1w.sv gec_out_ptr.sv gec_out_fifo.sv gec_out_rec.sv gec_out.sv)
include $(ROOT)/dv/unit/out/params.mk
SEEDS ?= $(OUT_SEEDS)

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wall -Wno-fatal --top-module gec_out_tb

.PHONY: all lint elab test test-macros clean

all: lint elab test

lint:
	verilator --lint-only -Wall $(ROOT)/rtl/gec.vlt $(RTL) --top-module gec_out
	verilator --lint-only -Wall --timing $(ROOT)/rtl/gec.vlt $(RTL) $(CURDIR)/gec_out_tb.sv \
	  --top-module gec_out_tb
	slang --top gec_out $(RTL)
	slang --top gec_out_tb $(RTL) $(CURDIR)/gec_out_tb.sv

elab:
	mkdir -p $(BUILD)/elab
	printf '%s\n' $(RTL) > $(BUILD)/elab/gec_out.f
	TMPDIR=/tmp ELAB_TOP=gec_out ELAB_FILELIST=$(BUILD)/elab/gec_out.f ELAB_OUT=$(BUILD)/elab \
	  yosys -q -l $(BUILD)/elab/yosys.log -c $(ROOT)/syn/elab.tcl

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

# the same test on the ASAP7 macro models behind the RAM wrapper
$(BUILD)/macros/Vgec_out_tb: $(RTL) gec_out_tb.sv $(ROOT)/dv/macros/fakeregfile_128x64.sv
	mkdir -p $(BUILD)/macros
	verilator $(VFLAGS) -DGEC_ASAP7_MACROS $(ROOT)/rtl/gec.vlt --Mdir $(BUILD)/macros -o Vgec_out_tb \
	  $(ROOT)/dv/macros/fakeregfile_128x64.sv $(RTL) $(CURDIR)/gec_out_tb.sv \
	  > $(BUILD)/macros/build.log 2>&1 || (cat $(BUILD)/macros/build.log; exit 1)

test-macros: $(BUILD)/macros/Vgec_out_tb
	@if $(BUILD)/macros/Vgec_out_tb +verilator+rand+reset+2 +verilator+seed+1 \
	     > $(BUILD)/macros/seed1.log 2>&1 && grep -q '^PASS' $(BUILD)/macros/seed1.log; then \
	  echo "PASS gec_out on the macro models"; \
	else \
	  echo "FAIL gec_out on the macro models ($(BUILD)/macros/seed1.log)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)/Vgec_out_tb $(BUILD)/*.cpp $(BUILD)/*.h $(BUILD)/*.mk $(BUILD)/*.o $(BUILD)/macros
