# =============================================================================
# model.mk : reference model self-tests
# =============================================================================
.PHONY: unit_model model_cases

unit_model:
	@cd dv/model && $(PYTHON) -m tests

model_cases:
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.gen

-include dv/model/loop.mk
