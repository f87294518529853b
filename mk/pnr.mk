# Unit layout through the whole OpenROAD flow on ASAP7

FLOW_HOME ?= /opt/orfs/flow
PKD_PNR_DIR ?= $(abspath $(BUILD_DIR)/pnr)
PKD_PNR_CORES ?= 3
PKD_PNR_LIMIT ?= 40000
PKD_PNR_UNITS ?= fe dec mf str fsc seq mxe pp spad dmap regs
PKD_PNR_RUNS ?= mxe_4x2 mf_tw256 mf_w32 dec str regs

PKD_PNR_TABLE = $(PYTHON) syn/pnr_report.py --dir $(PKD_PNR_DIR) --limit $(PKD_PNR_LIMIT) \
  --runs "$(PKD_PNR_RUNS)" --units "$(PKD_PNR_UNITS)"

.PHONY: pnr pnr-report

# Lay out one run at a time, because a run takes most of the memory of a shared machine
pnr:
	@for run in $(PKD_PNR_RUNS); do $(MAKE) --no-print-directory pnr-$$run; done
	$(PKD_PNR_TABLE)

pnr-report:
	$(PKD_PNR_TABLE)

# Time a finished layout again against the current SDC, for example after a change of the budgets
pnr-retime-%:
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PKD_PNR_DIR)/$* \
	  $$(sed -n 's/^unit \(.*\)/PKD_UNIT=\1/p; s/^top \(.*\)/PKD_TOP=\1/p' $(PKD_PNR_DIR)/$*/run.txt) \
	  run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl > $(PKD_PNR_DIR)/$*/retime.log 2>&1
	@cat $(PKD_PNR_DIR)/$*/reports/asap7/*/base/6_pkd_corners.rpt

# Lay out one unit or submodule of the small build
# Arguments are run name, unit, top module and top parameters.
define PKD_PNR_RULE
.PHONY: pnr-$(1)
pnr-$(1):
	@mkdir -p $(PKD_PNR_DIR)/$(1)
	@printf 'unit %s\ntop %s\nsize %s\n' '$(2)' '$(3)' '$(if $(4),$(4),LANES 1)' > $(PKD_PNR_DIR)/$(1)/run.txt
	@echo "== pnr $(1): $(3) $(4)"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PKD_PNR_DIR)/$(1) \
	  PKD_UNIT=$(2) PKD_TOP=$(3) PKD_TOP_PARAMS="$(4)" NUM_CORES=$(PKD_PNR_CORES) \
	  > $(PKD_PNR_DIR)/$(1)/flow.log 2>&1; \
	  echo $$$$? > $(PKD_PNR_DIR)/$(1)/flow.rc; \
	  echo "== pnr $(1): flow exit code $$$$(cat $(PKD_PNR_DIR)/$(1)/flow.rc)"
endef

# Engine at a reduced array, the filter by its twiddle stages, the small units whole
# Each transform of the filter is over the cell limit alone, so the W256 and W32 twiddles of
# the small build's two paths are laid out instead.
$(eval $(call PKD_PNR_RULE,mxe_4x2,mxe,pkd_mxe,ROWS 4 COLS 2))
$(eval $(call PKD_PNR_RULE,mf_tw256,mf,pkd_mf_tw256,PATHS 2 POS_W 7))
$(eval $(call PKD_PNR_RULE,mf_w32,mf,pkd_mf_rotc,PATHS 2 POS_W 7 KIND 6))
$(eval $(call PKD_PNR_RULE,dec,dec,pkd_dec,))
$(eval $(call PKD_PNR_RULE,str,str,pkd_str,))
$(eval $(call PKD_PNR_RULE,regs,regs,pkd_regs,))
