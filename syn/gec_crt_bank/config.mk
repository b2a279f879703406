export DESIGN_NAME = gec_crt_bank
EXTRA_VERILOG_FILES = $(GEC_ROOT)/rtl/gec_tcam_store.sv

# layout
ifeq ($(GEC_PNR),1)
export CORE_UTILIZATION = 45
# estimated from the gec_act layout scaled to this die, not yet measured
export GEC_CLOCK_INSERTION = 290
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
