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
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION ?= 40
