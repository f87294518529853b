# Planted RTL faults, each on a copy of the tree against its own test

MUTANT_SCRIPT := $(PYTHON) dv/mutants/run_mutant.py
MUTANT_DIR ?= $(BUILD_DIR)/mutants
MUTANT_JOBS ?= $(shell n=$$(nproc); [ $$n -gt 8 ] && n=8; echo $$n)
MUTANT_IDS = $(shell $(MUTANT_SCRIPT) list)
MUTANT_BASES = $(shell $(MUTANT_SCRIPT) bases)

.PHONY: mutants mutants-run

# Run every mutant and the unchanged tests in parallel, then count the outcomes
mutants:
	@rm -rf $(MUTANT_DIR)
	@mkdir -p $(MUTANT_DIR)
	@echo "== mutants: $(words $(MUTANT_IDS)) mutants, $(MUTANT_JOBS) at a time"
	@$(MAKE) --no-print-directory -j $(MUTANT_JOBS) mutants-run
	@$(MUTANT_SCRIPT) tally --out $(MUTANT_DIR)

mutants-run: $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-base-,$(MUTANT_BASES))

mutant-base-%:
	@$(MUTANT_SCRIPT) base $(subst +, ,$*) --out $(MUTANT_DIR)

mutant-%:
	@$(MUTANT_SCRIPT) run $* --out $(MUTANT_DIR)
