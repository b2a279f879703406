export DESIGN_NAME = gec_rul
EXTRA_VERILOG_FILES = $(GEC_ROOT)/rtl/gec_tcam_store.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The slang frontend copies a module per instance unless instance caching is
# enabled, so the banks are read with it to be mapped once.
export SYNTH_HIERARCHICAL = 1
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
