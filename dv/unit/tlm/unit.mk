# PYTHON MODEL SELF-TESTS

TESTS += tlm_selftest

$(RES)/tlm_selftest.res: $(wildcard dv/tlm/*.py dv/stim/*.py)
	@mkdir -p $(BUILD)/tlm $(RES)
	@if $(PYTHON) -m pytest -q -p no:cacheprovider dv/tlm > $(BUILD)/tlm/pytest.log 2>&1; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL pytest: $$(tail -n 1 $(BUILD)/tlm/pytest.log)" > $@; \
	fi
