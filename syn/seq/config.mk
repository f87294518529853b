# seq unit synthesis

export PKD_UNIT = seq
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
