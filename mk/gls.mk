# Gate-level runs of the small build top with the engine at a reduced array

FLOW_HOME ?= /opt/orfs/flow
PKD_GLS_DIR ?= $(abspath $(BUILD_DIR)/gls)
PKD_GLS_UNITS = fe dec mf str fsc seq spad mxe pp dmap regs
PKD_GLS_NETLIST = $(PKD_GLS_DIR)/pkd_top_gl.v
PKD_GLS_SHELL = $(PKD_GLS_DIR)/shell/results/asap7/pkd_top/base/1_2_yosys.v
PKD_GLS_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PKD_GLS_MACROS = $(sort $(wildcard rtl/common/macros/*.v))
PKD_IVERILOG ?= iverilog
PKD_VERILATOR ?= verilator
PKD_GLS_JOBS ?= 2
PKD_GLS_SEED ?= 1
PKD_GLS_TEST_UNITS ?= $(PKD_GLS_UNITS)
PKD_GLS_BENCH = dv/gls/tb_gls_top.sv dv/tb/top/pkd_tb_adc.sv dv/tb/top/pkd_tb_axi_mem.sv \
  dv/tb/top/pkd_tb_fec_sink.sv dv/tb/top/pkd_tb_watchdog.sv
PKD_GLS_VERILATOR = $(PKD_VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(PKD_GLS_JOBS) -Irtl/include -Idv/tb/common \
  --top-module tb_gls_top

# Array of the gate-level top, and the top parameters of each unit netlist
PKD_GLS_ROWS ?= 8
PKD_GLS_COLS ?= 2
PKD_GLS_PARAMS_seq = ROWS $(PKD_GLS_ROWS) COLS $(PKD_GLS_COLS)
PKD_GLS_PARAMS_mxe = ROWS $(PKD_GLS_ROWS) COLS $(PKD_GLS_COLS)
PKD_GLS_PARAMS_pp = ROWS $(PKD_GLS_ROWS) COLS $(PKD_GLS_COLS)
PKD_GLS_PARAMS_regs = ROWS $(PKD_GLS_ROWS) COLS $(PKD_GLS_COLS)
PKD_GLS_PARAMS_spad = ROWS $(PKD_GLS_ROWS)
PKD_GLS_UNIT_NETLIST = $(PKD_GLS_DIR)/synth/$(1)_small/results/asap7/pkd_$(1)/base/1_2_yosys.v

.PHONY: gls gls-netlist gls-reset gls-reset-rtl gls-test gls-test-rtl gls-test-units

gls: gls-reset

# Synthesize each unit that has no netlist yet, then the top with the units as black boxes
gls-netlist:
	@$(foreach unit,$(PKD_GLS_UNITS),test -s $(call PKD_GLS_UNIT_NETLIST,$(unit)) || \
	  $(MAKE) --no-print-directory synth-$(unit)-small BUILD_DIR=$(PKD_GLS_DIR) \
	  PKD_TOP_PARAMS="$(PKD_GLS_PARAMS_$(unit))";)
	@mkdir -p $(PKD_GLS_DIR)/shell
	@echo "== gls: top level with black-box units"
	@env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/top/config.mk WORK_HOME=$(PKD_GLS_DIR)/shell PKD_TOP_SHELL=1 \
	  PKD_TOP_PARAMS="ROWS $(PKD_GLS_ROWS) COLS $(PKD_GLS_COLS)" $(PKD_GLS_SHELL) \
	  > $(PKD_GLS_DIR)/shell/flow.log 2>&1 || { echo "gls: top synthesis failed"; exit 1; }
	@echo "== gls: linking the unit netlists"
	@for part in $(PKD_GLS_SHELL) $(foreach unit,$(PKD_GLS_UNITS),$(call PKD_GLS_UNIT_NETLIST,$(unit))); do \
	  test -s $$part || { echo "gls: missing netlist $$part"; exit 1; }; \
	done
	@# The unit netlists are flat modules with their parameters applied, so drop the
	@# parameter lists that synthesis leaves on the black-box instances.
	@perl -0pe 's/^(\s*pkd_[a-z]+) #\(\n.*?\n\s*\) (u_\w+ \()/$$1 $$2/gms' $(PKD_GLS_SHELL) > $(PKD_GLS_NETLIST).tmp
	@cat $(foreach unit,$(PKD_GLS_UNITS),$(call PKD_GLS_UNIT_NETLIST,$(unit))) >> $(PKD_GLS_NETLIST).tmp
	@mv $(PKD_GLS_NETLIST).tmp $(PKD_GLS_NETLIST)
	@echo "== gls: wrote $(PKD_GLS_NETLIST), $$(grep -c '_ASAP7_75t_R ' $(PKD_GLS_NETLIST)) cells"

# Start the netlist from unknown state in Icarus and check the control outputs after reset
gls-reset:
	@test -s $(PKD_GLS_NETLIST) || { echo "gls: no netlist $(PKD_GLS_NETLIST), run make gls-netlist"; exit 1; }
	@echo "== gls: compiling the reset bench"
	@$(PKD_IVERILOG) -g2012 -Irtl/include -s tb_gls_reset -o $(PKD_GLS_DIR)/reset.vvp \
	  dv/gls/tb_gls_reset.v $(PKD_GLS_NETLIST) $(PKD_GLS_CELLS) $(PKD_GLS_MACROS) \
	  > $(PKD_GLS_DIR)/reset_build.log 2>&1 || { cat $(PKD_GLS_DIR)/reset_build.log; exit 1; }
	@echo "== gls: running the reset bench"
	@vvp -n $(PKD_GLS_DIR)/reset.vvp | tee $(PKD_GLS_DIR)/reset.log
	@grep -q "^gls: PASS" $(PKD_GLS_DIR)/reset.log

# Run the same bench on the RTL at the array of the netlist
gls-reset-rtl:
	@mkdir -p $(PKD_GLS_DIR)
	@echo "== gls: compiling the reset bench on the RTL"
	@$(PKD_IVERILOG) -g2012 -Irtl/include -s tb_gls_reset -s tb_gls_rtl_params -o $(PKD_GLS_DIR)/reset_rtl.vvp \
	  dv/gls/tb_gls_reset.v dv/gls/tb_gls_rtl_params.v $$(grep '^rtl/' rtl/pkd_small.f) \
	  > $(PKD_GLS_DIR)/reset_rtl_build.log 2>&1 || { cat $(PKD_GLS_DIR)/reset_rtl_build.log; exit 1; }
	@echo "== gls: running the reset bench on the RTL"
	@vvp -n $(PKD_GLS_DIR)/reset_rtl.vvp | tee $(PKD_GLS_DIR)/reset_rtl.log
	@grep -q "^gls: PASS" $(PKD_GLS_DIR)/reset_rtl.log

# Build the vectors and bank image of the top-level test in one folder
# Arguments are the folder and the Verilator sources.
define PKD_GLS_TEST_RUN
	@mkdir -p $(1)
	@echo "== gls: generating the one-layer test at STEP 8"
	@$(PYTHON) dv/gls/gen_top.py --out $(1) --seed $(PKD_GLS_SEED) > $(1)/gen.log 2>&1 || \
	  { cat $(1)/gen.log; exit 1; }
	@echo "== gls: compiling the top-level bench with Verilator"
	@$(PKD_GLS_VERILATOR) $(2) --Mdir $(1)/obj -o sim > $(1)/build.log 2>&1 || \
	  { tail -40 $(1)/build.log; exit 1; }
	@echo "== gls: running the top-level bench"
	@cd $(1) && ./obj/sim +verilator+rand+reset+2 +verilator+seed+$(PKD_GLS_SEED) | tee sim.log
	@grep -q "^TEST PASSED" $(1)/sim.log
endef

# Run one short top-level test on the netlist with the platform's cell models
gls-test:
	@test -s $(PKD_GLS_NETLIST) || { echo "gls: no netlist $(PKD_GLS_NETLIST), run make gls-netlist"; exit 1; }
	$(call PKD_GLS_TEST_RUN,$(PKD_GLS_DIR)/top,$(PKD_GLS_BENCH) $(PKD_GLS_NETLIST) $(PKD_GLS_CELLS) $(PKD_GLS_MACROS))

# Run the same test on the RTL at the array of the netlist
gls-test-rtl:
	$(call PKD_GLS_TEST_RUN,$(PKD_GLS_DIR)/top_rtl,+define+PKD_GLS_RTL $(PKD_GLS_BENCH) $$(grep '^rtl/' rtl/pkd_small.f))

# Run the test once per unit, with that unit's netlist in the RTL top and every other unit in RTL
# The RTL top passes its parameters to the unit, which the flat netlist no longer has.
gls-test-units:
	@for unit in $(PKD_GLS_TEST_UNITS); do $(MAKE) --no-print-directory gls-test-unit-$$unit || exit 1; done

gls-test-unit-%:
	@test -s $(call PKD_GLS_UNIT_NETLIST,$*) || { echo "gls: no netlist of $*, run make gls-netlist"; exit 1; }
	@echo "== gls: $* netlist in the RTL top"
	$(call PKD_GLS_TEST_RUN,$(PKD_GLS_DIR)/top_$*,-Wno-PINNOTFOUND +define+PKD_GLS_RTL $(PKD_GLS_BENCH) \
	  $$(grep '^rtl/' rtl/pkd_small.f | grep -v '^rtl/$*/') $(call PKD_GLS_UNIT_NETLIST,$*) $(PKD_GLS_CELLS) \
	  $(PKD_GLS_MACROS))
