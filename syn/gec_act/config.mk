export DESIGN_NAME = gec_act
EXTRA_VERILOG_FILES = $(GEC_ROOT)/rtl/gec_ram_sp.sv $(GEC_ROOT)/rtl/gec_ram_1r1w.sv
export VERILOG_DEFINES = -D GEC_ASAP7_MACROS

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# layout
# The macros are placed by hand with their pins towards the core. Placed by
# the macro placer they formed one blocked strip along the die edge, and the
# clock buffers of their clock pins could not be legalized.
ifeq ($(GEC_PNR),1)
export DIE_AREA = 0 0 200 200
export CORE_AREA = 10 10 190 190
# clock insertion delay of the last layout run of this unit, after CTS
export GEC_CLOCK_INSERTION = 450
export MACRO_PLACEMENT_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/macro_place.tcl
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
