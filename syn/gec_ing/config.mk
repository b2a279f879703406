export DESIGN_NAME = gec_ing
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
