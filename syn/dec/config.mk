# dec unit synthesis

export PKD_UNIT = dec
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
