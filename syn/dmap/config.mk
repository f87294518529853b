# dmap unit synthesis

export PKD_UNIT = dmap
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
