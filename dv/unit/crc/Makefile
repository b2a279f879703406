# unit testbenches of gec_crt, gec_rul and gec_csr
ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/crc
RTL := $(ROOT)/rtl
JOBS ?= 8
# the generated C++ is large and the runs are short, so it is compiled without optimization
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
          --x-initial unique --x-assign unique \
          --output-split 20000 --output-split-cfuncs 2000 -j $(JOBS) \
          -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
RUNFLAGS := +verilator+rand+reset+2

include $(ROOT)/dv/unit/crc/params.mk
SEEDS := $(CRC_SEEDS)

# sources of each testbench
SRC_tb_crt := $(RTL)/gec_pkg.sv $(RTL)/gec_tcam_store.sv $(RTL)/gec_crt_bank.sv $(RTL)/gec_crt.sv \
              tb_crt.sv
SRC_tb_rul := $(RTL)/gec_pkg.sv $(RTL)/gec_tcam_store.sv $(RTL)/gec_rul_prio.sv \
              $(RTL)/gec_rul_bank.sv $(RTL)/gec_rul.sv tb_rul.sv
SRC_tb_csr := $(RTL)/gec_pkg.sv $(RTL)/gec_csr.sv tb_csr.sv

.PHONY: all test $(CRC_RUNS) latch

all test: $(CRC_RUNS)

# $(1) name, $(2) top, $(3) sources, $(4) parameters
define unit_tb
$(BUILD)/$(1)/V$(2): $(3)
	verilator $(VFLAGS) $(4) --top-module $(2) -Mdir $(BUILD)/$(1) $(3) > $(BUILD)/$(1).build.log 2>&1 \
	  || (tail -20 $(BUILD)/$(1).build.log; exit 1)

$(1): $(BUILD)/$(1)/V$(2)
	@set -e; for seed in $(SEEDS); do \
	  $(BUILD)/$(1)/V$(2) $(RUNFLAGS) +verilator+seed+$$$$seed +seed=$$$$seed > $(BUILD)/$(1).$$$$seed.log 2>&1 \
	    || { tail -20 $(BUILD)/$(1).$$$$seed.log; echo "FAIL $(1) seed $$$$seed"; exit 1; }; \
	  grep -q '^PASS' $(BUILD)/$(1).$$$$seed.log || { echo "FAIL $(1) seed $$$$seed"; exit 1; }; \
	  echo "PASS $(1) seed $$$$seed: $$$$(grep -h 'errors' $(BUILD)/$(1).$$$$seed.log | head -1)"; \
	done
endef

$(shell mkdir -p $(BUILD))
$(foreach run,$(CRC_RUNS),$(eval $(call unit_tb,$(run),$(CRC_TOP_$(run)),$(SRC_$(CRC_TOP_$(run))),$(CRC_PAR_$(run)))))

# yosys read of each unit, fails on a latch or a failed check
YOSYS_CHECK := hierarchy; proc; opt_clean; check -assert; \
               select -assert-none t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr

latch:
	@set -e; cd $(ROOT); for unit in "gec_crt rtl/gec_tcam_store.sv rtl/gec_crt_bank.sv rtl/gec_crt.sv" \
	    "gec_csr rtl/gec_csr.sv" \
	    "gec_rul rtl/gec_tcam_store.sv rtl/gec_rul_prio.sv rtl/gec_rul_bank.sv rtl/gec_rul.sv"; do \
	  set -- $$unit; top=$$1; shift; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/yosys_$$top.log \
	    -p "read_slang rtl/gec_pkg.sv $$* --top $$top; $(YOSYS_CHECK)" \
	    || { echo "FAIL latch $$top"; exit 1; }; \
	  echo "PASS latch $$top"; \
	done
