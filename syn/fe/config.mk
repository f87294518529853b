# fe unit synthesis

export PKD_UNIT = fe
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
