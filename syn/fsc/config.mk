# fsc unit synthesis

export PKD_UNIT = fsc
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
