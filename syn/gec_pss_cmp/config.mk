export DESIGN_NAME = gec_pss_cmp
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export VERILOG_FILES = $(GEC_ROOT)/rtl/gec_pss_pkg.sv \
                       $(GEC_ROOT)/rtl/gec_pss_cmp_sig.sv \
                       $(GEC_ROOT)/rtl/gec_pss_cmp.sv

# The 32 signature compares are one module read with instance caching, so
# that it is mapped once and the unit's netlist holds it 32 times by reference.
export SYNTH_HIERARCHICAL = 1
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
