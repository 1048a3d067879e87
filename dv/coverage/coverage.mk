COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS  ?= 4

# The top-level suite runs at NSYM = 16, which builds and runs several times faster than 128.
COVERAGE_NSYM  ?= 16

.PHONY: coverage

# The logs are removed first, so a run that stops early cannot leave the last run's results.
coverage: venv
	@mkdir -p $(COVERAGE_BUILD)
	rm -f $(COVERAGE_BUILD)/top.log $(COVERAGE_BUILD)/unit.log $(COVERAGE_BUILD)/merged.dat
	-$(PY) dv/coverage/run_coverage.py --build $(COVERAGE_BUILD) --nsym $(COVERAGE_NSYM) --jobs $(COVERAGE_JOBS)
	$(PY) dv/coverage/report.py --build $(COVERAGE_BUILD) | tee $(COVERAGE_BUILD)/report.txt; exit $${PIPESTATUS[0]}
