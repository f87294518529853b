# Formal proofs, one SymbiYosys run per folder of dv/formal
# sby exits non-zero on a failed, undecided or timed-out proof, so each of them fails the target.

FORMAL_PROOFS := $(notdir $(wildcard dv/formal/*))
FORMAL_DIR ?= $(BUILD_DIR)/formal

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "== formal: $(words $(FORMAL_PROOFS)) proofs passed"

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "== formal $*: sby dv/formal/$*/$*.sby"
	sby -f -d $(FORMAL_DIR)/$* dv/formal/$*/$*.sby > $(FORMAL_DIR)/$*.log 2>&1 \
	  || { tail -n 20 $(FORMAL_DIR)/$*.log; echo "== formal $*: FAILED"; exit 1; }
	@grep -h "DONE" $(FORMAL_DIR)/$*.log
