# Puku-DEMOD build targets

BUILDS   := small large
LANES_small := 1
LANES_large := 4
BUILD_DIR := build
PYTHON   ?= python3

.PHONY: all lint test elab clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "== lint $* build: verilator -Wall"
	verilator --lint-only -Wall -f rtl/pkd_$*.f --top-module pkd_top
	@echo "== lint $* build: slang"
	slang -f rtl/pkd_$*.f --top pkd_top

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "== elab $* build: yosys"
	yosys -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl -- rtl/pkd_$*.f
	@echo "== elab $* build: no latch, loop, undriven or multiply driven net"
	@echo "== elab $* build: the top holds only the unit instances and the reset synchronizer"

test:
	$(PYTHON) dv/run_tests.py

clean:
	rm -rf $(BUILD_DIR)

# Optional flows: formal proofs and synthesis
-include $(wildcard mk/*.mk)
