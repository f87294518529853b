# Top-level synthesis

export PKD_UNIT = top
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export VERILOG_FILES = $(sort $(wildcard $(PKD_ROOT)/rtl/*/*.v)) \
    $(sort $(wildcard $(PKD_ROOT)/rtl/common/macros/*.v))

# Keep the units as black boxes, for a top that links the unit netlists
ifneq ($(PKD_TOP_SHELL),)
export SYNTH_BLACKBOXES = pkd_fe pkd_dec pkd_mf pkd_str pkd_fsc pkd_seq pkd_spad pkd_mxe pkd_pp pkd_dmap pkd_regs
endif
