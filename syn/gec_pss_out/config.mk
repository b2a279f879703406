export DESIGN_NAME = gec_pss_out
export VERILOG_DEFINES = -D GEC_ASAP7_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export VERILOG_FILES = $(GEC_ROOT)/rtl/gec_pss_pkg.sv \
                       $(GEC_ROOT)/rtl/gec_ram_1r1w.sv \
                       $(GEC_ROOT)/rtl/gec_out_ptr.sv \
                       $(GEC_ROOT)/rtl/gec_out_rec.sv \
                       $(GEC_ROOT)/rtl/gec_pss_out.sv
