# =============================================================================
# shadow_formal.mk : shadow commit proof
# =============================================================================
SHADOW_FORMAL_DIR   := $(abspath $(BUILD_DIR))/shadow_formal
SHADOW_FORMAL_TASKS := shadow_prove shadow_cover

.PHONY: formal_shadow

# Every task must end in PASS; an undecided or failed task fails the target.
formal_shadow:
	@mkdir -p $(SHADOW_FORMAL_DIR)
	@status=0; for task in $(SHADOW_FORMAL_TASKS); do \
	  ( cd dv/formal/shadow && sby -f -d $(SHADOW_FORMAL_DIR)/$$task shadow.sby $$task \
	      >$(SHADOW_FORMAL_DIR)/$$task.log 2>&1 ); rc=$$?; \
	  tail -n 1 $(SHADOW_FORMAL_DIR)/$$task.log; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(SHADOW_FORMAL_DIR)/$$task.log; then \
	    echo "PASS formal_shadow_$$task"; else echo "FAIL formal_shadow_$$task"; status=1; fi; \
	done; exit $$status
