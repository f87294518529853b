# str unit synthesis

export PKD_UNIT = str
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
