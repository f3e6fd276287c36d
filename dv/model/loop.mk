# =============================================================================
# loop.mk : closed-loop jitter of the loop assist model
# =============================================================================
.PHONY: loop_jitter

# outside CI: about 6,000 dumps of the bit-exact channel and loop
loop_jitter:
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.jitter --seconds 6
