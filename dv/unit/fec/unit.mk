# FEC REFERENCE SELF-TEST
# The column decoder, weights and block rebuild of dv/fec against reedsolo.

TESTS += fec_selftest

$(RES)/fec_selftest.res: $(wildcard dv/fec/*.py) dv/stim/radio.py
	@mkdir -p $(BUILD)/fec_ref $(RES)
	@if $(PYTHON) -m pytest -q -p no:cacheprovider dv/fec > $(BUILD)/fec_ref/pytest.log 2>&1; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL pytest: $$(tail -n 1 $(BUILD)/fec_ref/pytest.log)" > $@; \
	fi; head -1 $@ | sed 's/^/fec_selftest: /'

# FIGURES
# The measurement tests print a FIGURE line with the requirement's target. A missing figure
# fails this target.

FEC_FIGURES := kes_era_slow_path:kes_era fec_first_beat:fec fec_first_beat_four:fec \
               fec_first_beat_worst:fec fec_slow_two_blocks:fec

.PHONY: fec-figures
fec-figures:
	-@$(MAKE) --no-print-directory -k $(foreach f,$(FEC_FIGURES),$(RES)/$(firstword $(subst :, ,$(f))).res)
	@status=0; for f in $(FEC_FIGURES); do \
	  test=$${f%%:*}; dir=$(BUILD)/$${f#*:}/$$test; \
	  if grep -h FIGURE $$dir/check.log 2>/dev/null | sed "s/^/$$test: /"; then :; \
	  else echo "$$test: no figure"; status=1; fi; \
	  head -1 $(RES)/$$test.res 2>/dev/null | sed "s/^/$$test: /"; \
	done; exit $$status
