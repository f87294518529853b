# Unit synthesis on ASAP7 through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
PKD_SYNTH_DIR := $(BUILD_DIR)/synth
PKD_SYNTH_UNITS ?= fe dec mf str dmap regs spad mxe pp fsc seq
PKD_SYNTH_BUILDS ?= small
PKD_SYNTH_LIMIT ?= 40000

.PHONY: synth

synth: $(foreach build,$(PKD_SYNTH_BUILDS),$(foreach unit,$(PKD_SYNTH_UNITS),synth-$(unit)-$(build)))
	$(PYTHON) syn/synth_cells.py --dir $(PKD_SYNTH_DIR) --limit $(PKD_SYNTH_LIMIT) \
	  --units "$(PKD_SYNTH_UNITS)" --builds "$(PKD_SYNTH_BUILDS)"

# Run one unit in one build, keeping going on a failure so every unit is reported
define PKD_SYNTH_RULE
.PHONY: synth-$(1)-$(2)
synth-$(1)-$(2):
	@mkdir -p $(PKD_SYNTH_DIR)/$(1)_$(2)
	@echo "== synth $(1) $(2) build"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
	  WORK_HOME=$(CURDIR)/$(PKD_SYNTH_DIR)/$(1)_$(2) \
	  PKD_LANES=$(LANES_$(2)) synth \
	  > $(PKD_SYNTH_DIR)/$(1)_$(2)/flow.log 2>&1; \
	  echo $$$$? > $(PKD_SYNTH_DIR)/$(1)_$(2)/flow.rc; \
	  echo "== synth $(1) $(2) build: flow exit code $$$$(cat $(PKD_SYNTH_DIR)/$(1)_$(2)/flow.rc)"
endef

$(foreach build,$(PKD_SYNTH_BUILDS),$(foreach unit,$(PKD_SYNTH_UNITS),\
  $(eval $(call PKD_SYNTH_RULE,$(unit),$(build)))))
