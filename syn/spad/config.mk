# spad unit synthesis

export PKD_UNIT = spad
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
