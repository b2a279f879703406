export DESIGN_NAME = gec_out
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
