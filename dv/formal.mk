# SymbiYosys proofs of dv/formal, each in its own folder under $(BUILD)/formal. Every proof
# runs two solver processes (base case and induction), so two proofs at a time use four cores.
SBY ?= sby
FORMAL_JOBS ?= 2
FORMAL_DIR := $(BUILD)/formal
# the solve, accumulation and build proofs take longest, so they start first
FORMAL_FIRST := hmp_solve hmp_gram hmp_lutgen
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
FORMAL_PROOFS := $(filter $(FORMAL_FIRST),$(FORMAL_PROOFS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))

.PHONY: formal

formal:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) is not on PATH"; exit 1; }
	@command -v $(YOSYS) >/dev/null || { echo "formal: $(YOSYS) is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  '$(SBY) -f -d $(FORMAL_DIR)/{} dv/formal/{}.sby > $(FORMAL_DIR)/{}.log 2>&1; \
	   echo "formal: {} $$(sed -n "s/.*DONE (\([A-Z]*\).*/\1/p" $(FORMAL_DIR)/{}.log)" \
	     "$$(sed -n "s/.*Elapsed clock time.*(\([0-9]*\)).*/\1 s/p" $(FORMAL_DIR)/{}.log)"'
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  if ! grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$$proof.log; then \
	    echo "formal: $$proof did not pass, see $(FORMAL_DIR)/$$proof.log"; \
	    grep -h 'failed assertion' $(FORMAL_DIR)/$$proof.log || true; \
	    failed=1; \
	  fi; \
	done; \
	test -n "$(FORMAL_PROOFS)" || { echo "formal: no proofs found"; exit 1; }; \
	exit $$failed
