# =============================================================================
# eqy.mk : equivalence proofs of surviving mutants
# =============================================================================
MUTANT_EQY_DIR  := $(abspath $(BUILD_DIR))/mutant_eqy
MUTANT_EQY_JOBS ?= 2
MUTANT_EQY_IDS  := $(sort $(basename $(notdir $(wildcard dv/mutants/eqy/*.eqy))))

.PHONY: mutant_eqy $(addprefix mutant_eqy_,$(MUTANT_EQY_IDS))

# One target per proof, on both builds, and one for every proof. A failed,
# undecided or missing proof fails the target.
mutant_eqy:
	@$(PYTHON) dv/mutants/prove_equivalent.py --out $(MUTANT_EQY_DIR) --jobs $(MUTANT_EQY_JOBS)

$(addprefix mutant_eqy_,$(MUTANT_EQY_IDS)): mutant_eqy_%:
	@$(PYTHON) dv/mutants/prove_equivalent.py --out $(MUTANT_EQY_DIR) --jobs $(MUTANT_EQY_JOBS) $*
