# mxe unit synthesis at reduced array size

export PKD_UNIT = mxe
PKD_TOP_PARAMS = ROWS 8 COLS 2
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
