export DESIGN_NAME = gec_rul
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
