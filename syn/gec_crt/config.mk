export DESIGN_NAME = gec_crt
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
