ROOT  := $(abspath ../../../..)
BUILD := $(ROOT)/build/pss_acc
RTL   := $(addprefix $(ROOT)/rtl/,gec_pss_pkg.sv gec_ram_1r1w.sv gec_out_ptr.sv gec_out_rec.sv \
           gec_pss_acc.sv gec_pss_out.sv)
VLT   := $(CURDIR)/gec_pss_acc.vlt
TB    := $(CURDIR)/gec_pss_acc_tb.sv
# the record store properties, bound into the queue for the test runs
PROPS := $(addprefix $(ROOT)/dv/formal/,gec_out_rec_props.sv gec_out_rec_bind.sv)
SEEDS ?= 1 2 3
JOBS  ?= 2

# full signature count and a reduced one
BUILDS      := full small
PAR_full    :=
PAR_small   := -GSIG_NUM=5
SEEDS_full  := $(SEEDS)
SEEDS_small := 1

VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
          --timescale 1ns/1ps -Wall -Wno-fatal --top-module gec_pss_acc_tb \
          -j $(JOBS) -CFLAGS -O1

.PHONY: all lint test clean

all: lint test

lint:
	verilator --lint-only -Wall $(VLT) $(RTL) --top-module gec_pss_acc
	verilator --lint-only -Wall $(VLT) $(RTL) --top-module gec_pss_acc $(PAR_small)
	verilator --lint-only -Wall $(VLT) $(RTL) --top-module gec_pss_out
	verilator --lint-only -Wall --timing $(VLT) $(RTL) $(TB) --top-module gec_pss_acc_tb
	slang --quiet -Werror --top gec_pss_acc $(RTL)
	slang --quiet -Werror --top gec_pss_acc -G SIG_NUM=5 $(RTL)
	slang --quiet -Werror --top gec_pss_out $(RTL)
	slang --quiet -Werror --top gec_pss_acc_tb $(RTL) $(TB)
	@echo "lint passed"

# $(1) build name
define tb_build
$(BUILD)/$(1)/Vgec_pss_acc_tb: $(RTL) $(TB) $(VLT) $(PROPS)
	mkdir -p $(BUILD)/$(1)
	verilator $(VFLAGS) $(PAR_$(1)) $(VLT) $(ROOT)/dv/formal/formal.vlt --Mdir $(BUILD)/$(1) -o Vgec_pss_acc_tb $(RTL) $(PROPS) $(TB) \
	  > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
endef
$(foreach build,$(BUILDS),$(eval $(call tb_build,$(build))))

test: $(BUILDS:%=$(BUILD)/%/Vgec_pss_acc_tb)
	@fail=0; \
	for build in $(BUILDS); do \
	  case $$build in full) seeds="$(SEEDS_full)";; *) seeds="$(SEEDS_small)";; esac; \
	  for seed in $$seeds; do \
	    log=$(BUILD)/$$build/seed$$seed.log; \
	    if $(BUILD)/$$build/Vgec_pss_acc_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	         +seed=$$seed > $$log 2>&1 && grep -q '^PASS$$' $$log && \
	       ! grep -q -i 'assertion failed\|%Error' $$log; then \
	      echo "PASS gec_pss_acc $$build seed $$seed"; \
	    else \
	      fail=$$((fail + 1)); echo "FAIL gec_pss_acc $$build seed $$seed ($$log)"; \
	    fi; \
	  done; \
	done; \
	if [ $$fail -eq 0 ]; then echo PASS; else echo FAIL; exit 1; fi

clean:
	rm -rf $(BUILD)
