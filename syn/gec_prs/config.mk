export DESIGN_NAME = gec_prs
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
