# Unit synthesis and slow-corner timing on ASAP7 through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
PKD_SYNTH_DIR ?= $(abspath $(BUILD_DIR)/synth)
PKD_SYNTH_UNITS ?= fe dec mf str dmap regs spad mxe pp fsc seq
PKD_SYNTH_BUILDS ?= small large
PKD_SYNTH_LIMIT ?= 40000
PKD_SYNTH_PERIOD ?= 3125
PKD_STA ?= sta

.PHONY: synth

synth: $(foreach build,$(PKD_SYNTH_BUILDS),$(foreach unit,$(PKD_SYNTH_UNITS),synth-$(unit)-$(build)))
	$(PYTHON) syn/synth_cells.py --dir $(PKD_SYNTH_DIR) --limit $(PKD_SYNTH_LIMIT) \
	  --period $(PKD_SYNTH_PERIOD) --units "$(PKD_SYNTH_UNITS)" --builds "$(PKD_SYNTH_BUILDS)"

# Synthesize one unit in one build, then time its netlist with OpenSTA at the slow corner
# A failing step leaves its exit code behind and the make goes on, so every unit is reported.
define PKD_SYNTH_RULE
.PHONY: synth-$(1)-$(2)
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
	@echo "== timing $(1) $(2) build"
	@rm -f $(PKD_SYNTH_DIR)/$(1)_$(2)/timing.txt
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
	  WORK_HOME=$(PKD_SYNTH_DIR)/$(1)_$(2) print-WC_LIB_FILES \
	  > $(PKD_SYNTH_DIR)/$(1)_$(2)/libs.log 2>&1; \
	  DESIGN_NAME=pkd_$(1) \
	  PKD_LIBS="$$$$(sed -n 's/^WC_LIB_FILES: //p' $(PKD_SYNTH_DIR)/$(1)_$(2)/libs.log)" \
	  PKD_NETLIST=$(PKD_SYNTH_DIR)/$(1)_$(2)/results/asap7/pkd_$(1)/base/1_2_yosys.v \
	  PKD_SDC=$(CURDIR)/syn/constraint.sdc \
	  PKD_REPORT=$(PKD_SYNTH_DIR)/$(1)_$(2)/timing.txt \
	  $(PKD_STA) -no_init -no_splash -exit $(CURDIR)/syn/timing.tcl \
	  > $(PKD_SYNTH_DIR)/$(1)_$(2)/sta.log 2>&1; \
	  echo $$$$? > $(PKD_SYNTH_DIR)/$(1)_$(2)/sta.rc; \
	  echo "== timing $(1) $(2) build: sta exit code $$$$(cat $(PKD_SYNTH_DIR)/$(1)_$(2)/sta.rc)"
endef

$(foreach build,$(PKD_SYNTH_BUILDS),$(foreach unit,$(PKD_SYNTH_UNITS),\
  $(eval $(call PKD_SYNTH_RULE,$(unit),$(build)))))
