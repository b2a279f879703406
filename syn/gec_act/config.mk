export DESIGN_NAME = gec_act
EXTRA_VERILOG_FILES = $(GEC_ROOT)/rtl/gec_ram_sp.sv $(GEC_ROOT)/rtl/gec_ram_1r1w.sv
export VERILOG_DEFINES = -D GEC_ASAP7_MACROS

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
