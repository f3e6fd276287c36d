# =============================================================================
# chan_regs_formal.mk : head age of the enable and commit checks
# =============================================================================
CHAN_REGS_FORMAL_DIR   := $(abspath $(BUILD_DIR))/chan_regs_formal
CHAN_REGS_FORMAL_TASKS := margin_prove margin_cover drain_prove drain_cover

.PHONY: formal_chan_regs

# Every task must end in PASS; an undecided or failed task fails the target.
formal_chan_regs:
	@mkdir -p $(CHAN_REGS_FORMAL_DIR)
	@status=0; for task in $(CHAN_REGS_FORMAL_TASKS); do \
	  ( cd dv/formal/chan_regs && sby -f -d $(CHAN_REGS_FORMAL_DIR)/$$task chan_regs.sby $$task \
	      >$(CHAN_REGS_FORMAL_DIR)/$$task.log 2>&1 ); rc=$$?; \
	  tail -n 1 $(CHAN_REGS_FORMAL_DIR)/$$task.log; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(CHAN_REGS_FORMAL_DIR)/$$task.log; then \
	    echo "PASS formal_chan_regs_$$task"; else echo "FAIL formal_chan_regs_$$task"; status=1; fi; \
	done; exit $$status
