# =============================================================================
# epoch_split.mk : epoch split proof of the split adder tree
# =============================================================================
ROOT         ?= $(CURDIR)
EPOCH_FORMAL := $(ROOT)/build/engine_formal
SBY          ?= sby

.PHONY: formal_epoch_split
formal_epoch_split:
	@mkdir -p $(EPOCH_FORMAL)
	@status=0; \
	for task in prove_smt prove_pdr; do \
	  rm -rf $(EPOCH_FORMAL)/epoch_split_$$task; \
	  if (cd $(ROOT)/dv/formal/epoch_split && $(SBY) -f -d $(EPOCH_FORMAL)/epoch_split_$$task \
	      epoch_split.sby $$task) > $(EPOCH_FORMAL)/$$task.log 2>&1 \
	      && grep -q "DONE (PASS" $(EPOCH_FORMAL)/$$task.log; then \
	    echo "PASS formal_epoch_split_$$task"; \
	  else \
	    echo "FAIL formal_epoch_split_$$task (see $(EPOCH_FORMAL)/$$task.log)"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
