MODEL_BUILD := $(BUILD)/model
MODEL_RUN := PYTHONPATH=$(ROOT)/dv/model PYTHONDONTWRITEBYTECODE=1

.PHONY: test-model test-model-slow accuracy accuracy-pbch accuracy-uci

# pytest returns 5 when it collects nothing, which must fail the target
test-model:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_BUILD) && $(MODEL_RUN) $(PYTHON) -m pytest -q -p no:cacheprovider \
	  -m "not slow" $(ROOT)/dv/model/tests; status=$$?; \
	  if [ $$status -eq 5 ]; then echo "no model tests collected"; exit 1; fi; exit $$status

test-model-slow:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_BUILD) && $(MODEL_RUN) $(PYTHON) -m pytest -q -p no:cacheprovider \
	  -m slow $(ROOT)/dv/model/tests; status=$$?; \
	  if [ $$status -eq 5 ]; then echo "no model tests collected"; exit 1; fi; exit $$status

accuracy:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_BUILD) && $(MODEL_RUN) $(PYTHON) -m atl_model.vectors accuracy \
	  --out $(MODEL_BUILD)/accuracy.txt

# the PBCH point alone, about two minutes
accuracy-pbch:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_BUILD) && $(MODEL_RUN) $(PYTHON) -m atl_model.accuracy --only pbch \
	  --out $(MODEL_BUILD)/accuracy_pbch.txt

# the three UCI points, not part of make accuracy
accuracy-uci:
	@mkdir -p $(MODEL_BUILD)
	cd $(MODEL_BUILD) && $(MODEL_RUN) $(PYTHON) -m atl_model.accuracy --only uci \
	  --out $(MODEL_BUILD)/accuracy_uci.txt

TESTS += test-model
