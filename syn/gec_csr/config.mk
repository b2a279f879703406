export DESIGN_NAME = gec_csr

# layout
# The die is set by the 2,636 ports rather than by the cell area, which fills
# about 30% of the core.
ifeq ($(GEC_PNR),1)
export DIE_AREA = 0 0 120 120
export CORE_AREA = 5 5 115 115
# estimated from the gec_act layout scaled to this die, not yet measured
export GEC_CLOCK_INSERTION = 380
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
