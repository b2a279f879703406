export DESIGN_NAME = gec_ptb
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
