# =============================================================================
# eqy.mk : equivalence proofs of surviving mutants
# =============================================================================
MUTANT_EQY_DIR  := $(abspath $(BUILD_DIR))/mutant_eqy
MUTANT_EQY_JOBS ?= 2

.PHONY: mutant_eqy

# Every proof in dv/mutants/eqy on both builds. A failed, undecided or
# missing proof fails the target.
mutant_eqy:
	@$(PYTHON) dv/mutants/prove_equivalent.py --out $(MUTANT_EQY_DIR) --jobs $(MUTANT_EQY_JOBS)
