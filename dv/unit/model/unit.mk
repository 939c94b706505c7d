TESTS += test-model

test-model:
	@mkdir -p $(BUILD)/model
	@echo "RUN   model self-test"
	@$(PYTHON) dv/model/tests/test_model.py > $(BUILD)/model/test.log 2>&1 && \
	  $(PYTHON) -m abd_model.run --case smoke --out $(BUILD)/model/smoke >> $(BUILD)/model/test.log 2>&1 || \
	  { tail -n 40 $(BUILD)/model/test.log; echo "FAIL $@: see $(BUILD)/model/test.log"; exit 1; }
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/model/test.log
	$(call test_pass)
