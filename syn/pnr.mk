# Layout of one unit or submodule

include $(dir $(lastword $(MAKEFILE_LIST)))$(PKD_UNIT)/config.mk

# Time every port against the boundary budgets at both corners
export SDC_FILE = $(PKD_ROOT)/syn/boundary.sdc

# Add the per-corner slacks and the unrouted net count to the final report
export POST_FINAL_REPORT_TCL = $(PKD_ROOT)/syn/pnr_corners.tcl
