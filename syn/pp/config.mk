# pp unit synthesis

export PKD_UNIT = pp
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
