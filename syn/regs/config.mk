# regs unit synthesis

export PKD_UNIT = regs
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
