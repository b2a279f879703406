export DESIGN_NAME = gec_pss_csr
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export VERILOG_FILES = $(GEC_ROOT)/rtl/gec_pss_pkg.sv \
                       $(GEC_ROOT)/rtl/gec_pss_csr.sv
