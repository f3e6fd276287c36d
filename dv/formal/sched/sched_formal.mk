# =============================================================================
# sched_formal.mk : scheduler proofs
# =============================================================================
SCHED_FORMAL_DIR   := $(abspath $(BUILD_DIR))/sched_formal
SCHED_FORMAL_TASKS := blocks_prove bound_prove bound_late_prove retire_prove reach_cover \
                      forward_small_cover forward_large_cover

.PHONY: formal_sched

# Every task must end in PASS; an undecided or failed task fails the target.
# The bound tasks assume the facts that blocks_prove proves, so they count as
# failed whenever blocks_prove has not passed.
formal_sched:
	@mkdir -p $(SCHED_FORMAL_DIR)
	@status=0; blocks=0; for task in $(SCHED_FORMAL_TASKS); do \
	  ( cd dv/formal/sched && sby -f -d $(SCHED_FORMAL_DIR)/$$task sched.sby $$task \
	      >$(SCHED_FORMAL_DIR)/$$task.log 2>&1 ); rc=$$?; \
	  tail -n 1 $(SCHED_FORMAL_DIR)/$$task.log; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(SCHED_FORMAL_DIR)/$$task.log; then \
	    if [ $$task = blocks_prove ]; then blocks=1; fi; \
	    case $$task in bound_*) assumes=1 ;; *) assumes=0 ;; esac; \
	    if [ $$assumes -eq 1 ] && [ $$blocks -ne 1 ]; then \
	      echo "FAIL formal_sched_$$task (assumes blocks_prove, which did not pass)"; status=1; \
	    else echo "PASS formal_sched_$$task"; fi; \
	  else echo "FAIL formal_sched_$$task"; status=1; fi; \
	done; exit $$status
