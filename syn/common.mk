# included by syn/<unit>/config.mk after it sets DESIGN_NAME
GEC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(GEC_ROOT)/rtl/gec_pkg.sv \
                       $(wildcard $(GEC_ROOT)/rtl/$(DESIGN_NAME).sv) \
                       $(sort $(wildcard $(GEC_ROOT)/rtl/$(DESIGN_NAME)_*.sv)) \
                       $(EXTRA_VERILOG_FILES)
export SDC_FILE = $(GEC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# hierarchy
# Modules above the keep size stay as their own netlist module. Instance
# caching makes read_slang share one module among instances with the same
# parameters, so that a repeated module is mapped once.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000
export SYNTH_SLANG_ARGS ?= --disable-instance-caching=false

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY = fake.*

# layout, set by syn/pnr.sh
ifeq ($(GEC_PNR),1)
ifeq ($(DIE_AREA),)
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
endif
export PLACE_DENSITY ?= 0.60
export POST_FINAL_REPORT_TCL = $(GEC_ROOT)/syn/pnr_report.tcl
endif
