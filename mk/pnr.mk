# Unit layout through the whole OpenROAD flow on ASAP7

FLOW_HOME ?= /opt/orfs/flow
PKD_PNR_DIR ?= $(abspath $(BUILD_DIR)/pnr)
PKD_PNR_CORES ?= 3
PKD_PNR_LIMIT ?= 40000
PKD_PNR_UNITS ?= fe dec mf str fsc seq mxe pp spad dmap regs
# Riskiest first, so that a failing layout shows early
PKD_PNR_RUNS ?= regs spad_cap spad_store pp_8x2 seq_front seq_sched seq_store fsc_pos fsc_acc fsc_vec \
  fsc_fine fsc_tree dmap_pack dmap_nvar fe_loop fe_guard mf_tw256 dec str mxe_4x2 mf_w32

PKD_PNR_TABLE = $(PYTHON) syn/pnr_report.py --dir $(PKD_PNR_DIR) --limit $(PKD_PNR_LIMIT) \
  --runs "$(PKD_PNR_RUNS)" --units "$(PKD_PNR_UNITS)" --defined "$(PKD_PNR_DEFINED)"

.PHONY: pnr pnr-report pnr-synth pnr-synth-report

# Lay out one run at a time, because a run takes most of the memory of a shared machine
pnr:
	@for run in $(PKD_PNR_RUNS); do $(MAKE) --no-print-directory pnr-$$run; done
	$(PKD_PNR_TABLE)

pnr-report:
	$(PKD_PNR_TABLE)

# Synthesize every run without laying it out, and check its cells against the limit
pnr-synth:
	@for run in $(PKD_PNR_RUNS); do $(MAKE) --no-print-directory pnr-synth-$$run; done
	$(PKD_PNR_TABLE) --synth

pnr-synth-report:
	$(PKD_PNR_TABLE) --synth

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
PKD_PNR_DEFINED += $(1)
.PHONY: pnr-$(1)
pnr-$(1):
	@mkdir -p $(PKD_PNR_DIR)/$(1)
	@printf 'unit %s\ntop %s\nsize %s\n' '$(2)' '$(3)' '$(if $(4),$(4),$(if $(filter pkd_$(2),$(3)),LANES 1,defaults))' > $(PKD_PNR_DIR)/$(1)/run.txt
	@echo "== pnr $(1): $(3) $(4)"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PKD_PNR_DIR)/$(1) \
	  PKD_UNIT=$(2) PKD_TOP=$(3) PKD_TOP_PARAMS="$(4)" NUM_CORES=$(PKD_PNR_CORES) \
	  > $(PKD_PNR_DIR)/$(1)/flow.log 2>&1; \
	  echo $$$$? > $(PKD_PNR_DIR)/$(1)/flow.rc; \
	  echo "== pnr $(1): flow exit code $$$$(cat $(PKD_PNR_DIR)/$(1)/flow.rc)"

# Run only the synthesis step of the same flow in the same folder, which the layout then reuses
.PHONY: pnr-synth-$(1)
pnr-synth-$(1):
	@mkdir -p $(PKD_PNR_DIR)/$(1)
	@printf 'unit %s\ntop %s\nsize %s\n' '$(2)' '$(3)' '$(if $(4),$(4),$(if $(filter pkd_$(2),$(3)),LANES 1,defaults))' > $(PKD_PNR_DIR)/$(1)/synth_run.txt
	@echo "== pnr synthesis $(1): $(3) $(4)"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$(PKD_PNR_DIR)/$(1) \
	  PKD_UNIT=$(2) PKD_TOP=$(3) PKD_TOP_PARAMS="$(4)" NUM_CORES=$(PKD_PNR_CORES) synth \
	  > $(PKD_PNR_DIR)/$(1)/synth.log 2>&1; \
	  echo $$$$? > $(PKD_PNR_DIR)/$(1)/synth.rc; \
	  echo "== pnr synthesis $(1): flow exit code $$$$(cat $(PKD_PNR_DIR)/$(1)/synth.rc)"
endef

# Small units whole, engine and post-processing at reduced arrays, the others by submodules
# Each transform of the filter is over the cell limit alone, so the W256 and W32 twiddles of
# the small build's two paths are laid out instead. A submodule run takes the parameters that
# the small build gives the submodule.
$(eval $(call PKD_PNR_RULE,mxe_4x2,mxe,pkd_mxe,ROWS 4 COLS 2))
$(eval $(call PKD_PNR_RULE,mf_tw256,mf,pkd_mf_tw256,PATHS 2 POS_W 7))
$(eval $(call PKD_PNR_RULE,mf_w32,mf,pkd_mf_rotc,PATHS 2 POS_W 7 KIND 6))
$(eval $(call PKD_PNR_RULE,dec,dec,pkd_dec,))
$(eval $(call PKD_PNR_RULE,str,str,pkd_str,))
$(eval $(call PKD_PNR_RULE,regs,regs,pkd_regs,))
$(eval $(call PKD_PNR_RULE,pp_8x2,pp,pkd_pp,ROWS 8 COLS 2))
$(eval $(call PKD_PNR_RULE,spad_cap,spad,pkd_spad_cap,LANES 1))
$(eval $(call PKD_PNR_RULE,spad_store,spad,pkd_spad_store,ROWS 32))
$(eval $(call PKD_PNR_RULE,fe_loop,fe,pkd_fe_loop,LANES 1))
$(eval $(call PKD_PNR_RULE,fe_guard,fe,pkd_fe_guard,LANES 1))
$(eval $(call PKD_PNR_RULE,fsc_tree,fsc,pkd_fsc_tree,N 128 W_IN 12 W_OUT 19))
$(eval $(call PKD_PNR_RULE,fsc_acc,fsc,pkd_fsc_acc,LANES 1))
$(eval $(call PKD_PNR_RULE,fsc_vec,fsc,pkd_fsc_vec,W_IN 24 TAG_W 17))
$(eval $(call PKD_PNR_RULE,fsc_fine,fsc,pkd_fsc_fine,))
$(eval $(call PKD_PNR_RULE,fsc_pos,fsc,pkd_fsc_pos,LANES 1))
$(eval $(call PKD_PNR_RULE,seq_front,seq,pkd_seq_front,LANES 1 BANK_WORDS 64 IDX_W 16))
$(eval $(call PKD_PNR_RULE,seq_sched,seq,pkd_seq_sched,LANES 1 COLS 4 BANK_WORDS 64 REC_DEPTH 256 IDX_W 16))
$(eval $(call PKD_PNR_RULE,seq_store,seq,pkd_seq_store,COLS 4 BANK_WORDS 64 REC_DEPTH 256 IDX_W 16))
$(eval $(call PKD_PNR_RULE,dmap_nvar,dmap,pkd_dmap_nvar,LANES 1))
$(eval $(call PKD_PNR_RULE,dmap_pack,dmap,pkd_dmap_pack,LANES 1))
