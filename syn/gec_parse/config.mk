export DESIGN_NAME = gec_parse
EXTRA_VERILOG_FILES = $(GEC_ROOT)/rtl/gec_ptb.sv \
                      $(GEC_ROOT)/rtl/gec_prs.sv \
                      $(GEC_ROOT)/syn/gec_parse/gec_parse.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
