# Unit synthesis and slow-corner timing on ASAP7 through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
PKD_SYNTH_DIR ?= $(abspath $(BUILD_DIR)/synth)
PKD_SYNTH_UNITS ?= fe dec mf str dmap regs spad mxe pp fsc seq
PKD_SYNTH_BUILDS ?= small large
PKD_SYNTH_LIMIT ?= 40000
PKD_SYNTH_PERIOD ?= 3125
PKD_STA ?= sta

PKD_SYNTH_RUNS = $(foreach build,$(PKD_SYNTH_BUILDS),$(foreach unit,$(PKD_SYNTH_UNITS),$(unit)-$(build)))
PKD_SYNTH_TABLE = $(PYTHON) syn/synth_cells.py --dir $(PKD_SYNTH_DIR) --limit $(PKD_SYNTH_LIMIT) \
  --period $(PKD_SYNTH_PERIOD) --units "$(PKD_SYNTH_UNITS)" --builds "$(PKD_SYNTH_BUILDS)"

.PHONY: synth synth-sta

synth: $(addprefix synth-,$(PKD_SYNTH_RUNS))
	$(PKD_SYNTH_TABLE)

# Time the netlists of earlier runs again, without synthesis
synth-sta: $(addprefix synth-sta-,$(PKD_SYNTH_RUNS))
	$(PKD_SYNTH_TABLE)

# Time one netlist with OpenSTA at the slow corner against one SDC
# Arguments are unit, build, SDC file and report name.
define PKD_STA_RUN
	@echo "== $(4) $(1) $(2) build"
	@rm -f $(PKD_SYNTH_DIR)/$(1)_$(2)/$(4).txt
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
	  WORK_HOME=$(PKD_SYNTH_DIR)/$(1)_$(2) print-WC_LIB_FILES \
	  > $(PKD_SYNTH_DIR)/$(1)_$(2)/libs.log 2>&1; \
	  DESIGN_NAME=pkd_$(1) \
	  PKD_LIBS="$$$$(sed -n 's/^WC_LIB_FILES: //p' $(PKD_SYNTH_DIR)/$(1)_$(2)/libs.log)" \
	  PKD_NETLIST=$(PKD_SYNTH_DIR)/$(1)_$(2)/results/asap7/pkd_$(1)/base/1_2_yosys.v \
	  PKD_SDC=$(CURDIR)/syn/$(3) \
	  PKD_REPORT=$(PKD_SYNTH_DIR)/$(1)_$(2)/$(4).txt \
	  $(PKD_STA) -no_init -no_splash -exit $(CURDIR)/syn/timing.tcl \
	  > $(PKD_SYNTH_DIR)/$(1)_$(2)/$(4).log 2>&1; \
	  echo $$$$? > $(PKD_SYNTH_DIR)/$(1)_$(2)/$(4).rc; \
	  echo "== $(4) $(1) $(2) build: sta exit code $$$$(cat $(PKD_SYNTH_DIR)/$(1)_$(2)/$(4).rc)"
endef

# Synthesize one unit in one build, then time its netlist with the unit SDC and the boundary SDC
# A failing step leaves its exit code behind and the make goes on, so every unit is reported.
define PKD_SYNTH_RULE
.PHONY: synth-$(1)-$(2) synth-sta-$(1)-$(2)
synth-$(1)-$(2):
	@mkdir -p $(PKD_SYNTH_DIR)/$(1)_$(2)
	@echo "== synth $(1) $(2) build"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
	  WORK_HOME=$(PKD_SYNTH_DIR)/$(1)_$(2) \
	  PKD_LANES=$(LANES_$(2)) $(if $(PKD_TOP_PARAMS),PKD_TOP_PARAMS="$(PKD_TOP_PARAMS)") synth \
	  > $(PKD_SYNTH_DIR)/$(1)_$(2)/flow.log 2>&1; \
	  echo $$$$? > $(PKD_SYNTH_DIR)/$(1)_$(2)/flow.rc; \
	  echo "== synth $(1) $(2) build: flow exit code $$$$(cat $(PKD_SYNTH_DIR)/$(1)_$(2)/flow.rc)"
$(call PKD_STA_RUN,$(1),$(2),constraint.sdc,timing)
$(call PKD_STA_RUN,$(1),$(2),boundary.sdc,boundary)

synth-sta-$(1)-$(2):
$(call PKD_STA_RUN,$(1),$(2),constraint.sdc,timing)
$(call PKD_STA_RUN,$(1),$(2),boundary.sdc,boundary)
endef

$(foreach build,$(PKD_SYNTH_BUILDS),$(foreach unit,$(PKD_SYNTH_UNITS),\
  $(eval $(call PKD_SYNTH_RULE,$(unit),$(build)))))

# Whole top of one build, kept out of the default list because it runs to a million cells
$(if $(filter top,$(PKD_SYNTH_UNITS)),,$(foreach build,$(PKD_SYNTH_BUILDS),\
  $(eval $(call PKD_SYNTH_RULE,top,$(build)))))

# Cells by module and by kind, for the largest units in the small build and for one PE
PKD_BREAKDOWN_UNITS ?= mf fsc seq dmap pp

.PHONY: synth-breakdown

synth-breakdown: $(addprefix synth-breakdown-,$(PKD_BREAKDOWN_UNITS)) synth-breakdown-pe

# Arguments are unit, top module, top parameters and run name.
define PKD_BREAKDOWN_RULE
.PHONY: synth-breakdown-$(4)
synth-breakdown-$(4):
	@rm -rf $(PKD_SYNTH_DIR)/breakdown/$(4)
	@mkdir -p $(PKD_SYNTH_DIR)/breakdown/$(4)
	@echo "== breakdown $(4)"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -s -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
	  WORK_HOME=$(PKD_SYNTH_DIR)/breakdown/$(4) print-WC_NLDM_LIB_FILES print-ADDITIONAL_LIBS \
	  > $(PKD_SYNTH_DIR)/breakdown/$(4)/libs.log 2>&1
	@PKD_ROOT=$(CURDIR) PKD_OUT=$(PKD_SYNTH_DIR)/breakdown/$(4) PKD_TOP=$(2) PKD_UNIT=$(1) \
	  PKD_TOP_PARAMS="$(3)" FLOW_HOME=$(FLOW_HOME) \
	  PKD_LIBS="$$$$(sed -n 's/^WC_NLDM_LIB_FILES: //p' $(PKD_SYNTH_DIR)/breakdown/$(4)/libs.log)" \
	  PKD_MACRO_LIBS="$$$$(sed -n 's/^ADDITIONAL_LIBS: //p' $(PKD_SYNTH_DIR)/breakdown/$(4)/libs.log)" \
	  yosys -q -l $(PKD_SYNTH_DIR)/breakdown/$(4)/yosys.log -c syn/breakdown.tcl
	$(PYTHON) syn/breakdown.py --dir $(PKD_SYNTH_DIR)/breakdown/$(4) --top $(2)
endef

$(foreach unit,$(PKD_BREAKDOWN_UNITS),\
  $(eval $(call PKD_BREAKDOWN_RULE,$(unit),pkd_$(unit),LANES $(LANES_small),$(unit))))
$(eval $(call PKD_BREAKDOWN_RULE,mxe,pkd_mxe_pe,,pe))
