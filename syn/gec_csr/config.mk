export DESIGN_NAME = gec_csr
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
