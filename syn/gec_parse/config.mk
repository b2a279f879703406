export DESIGN_NAME = gec_parse
EXTRA_VERILOG_FILES = $(GEC_ROOT)/rtl/gec_ptb_port.sv \
                      $(GEC_ROOT)/rtl/gec_ptb.sv \
                      $(GEC_ROOT)/rtl/gec_prs_stage.sv \
                      $(GEC_ROOT)/rtl/gec_prs.sv \
                      $(GEC_ROOT)/syn/gec_parse/gec_parse.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# each stage and read port kind is mapped once, the flat run does not fit in memory
export SYNTH_HIERARCHICAL = 1
