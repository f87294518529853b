# Formal proofs, one SymbiYosys run per folder of dv/formal

FORMAL_PROOFS := $(notdir $(wildcard dv/formal/*))
FORMAL_DIR ?= $(BUILD_DIR)/formal

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# List every proof with its mode, depth and time, and fail on a proof without a result
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@for proof in $(FORMAL_PROOFS); do \
	  test -s $(FORMAL_DIR)/$$proof.result || { echo "== formal $$proof: no result"; exit 1; }; \
	  cat $(FORMAL_DIR)/$$proof.result; \
	done
	@echo "== formal: $(words $(FORMAL_PROOFS)) proofs passed"

# A proof passes only when sby exits 0, its status file reads PASS and its log ends in a PASS line.
# sby exits non-zero on a failed, undecided or timed-out proof, and a missing or unreadable status
# or log fails the proof as well.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.log $(FORMAL_DIR)/$*.result
	@echo "== formal $*: sby dv/formal/$*/$*.sby"
	@mode=$$(awk '$$1 == "mode" {print $$2}' dv/formal/$*/$*.sby 2>/dev/null); \
	depth=$$(awk '$$1 == "depth" {print $$2}' dv/formal/$*/$*.sby 2>/dev/null); \
	start=$$(date +%s); \
	sby -f -d $(FORMAL_DIR)/$* dv/formal/$*/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk 'NR == 1 {print $$1}' $(FORMAL_DIR)/$*/status 2>/dev/null); \
	last=$$(grep -h "DONE (" $(FORMAL_DIR)/$*.log 2>/dev/null | tail -n 1); \
	if [ $$code -eq 0 ] && [ "$$status" = PASS ] && echo "$$last" | grep -q "DONE (PASS, rc=0)"; then \
	  echo "$*: PASS, $$mode depth $$depth, $$seconds s" > $(FORMAL_DIR)/$*.result; \
	  echo "== formal $*: PASS, $$mode depth $$depth, $$seconds s"; \
	else \
	  tail -n 20 $(FORMAL_DIR)/$*.log 2>/dev/null; \
	  echo "== formal $*: FAILED, sby exit $$code, status '$${status:-missing}', $$seconds s"; \
	  exit 1; \
	fi
