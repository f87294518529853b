# mf unit synthesis

export PKD_UNIT = mf
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
