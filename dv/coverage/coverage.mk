COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS  ?= 4

# The top-level suite runs at NSYM = 16, which builds and runs several times faster than 128.
COVERAGE_NSYM  ?= 16

.PHONY: coverage

# make test leaves coverage data of its own run, which is read when it is of
# this tree, test list and size. Otherwise the suite runs here again. The logs
# are removed first, so a run that stops early cannot leave the last results.
coverage: venv
	@mkdir -p $(COVERAGE_BUILD)
	rm -f $(COVERAGE_BUILD)/top.log $(COVERAGE_BUILD)/unit.log $(COVERAGE_BUILD)/adccal.log $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/report.txt
	$(PY) dv/coverage/run_coverage.py --build $(COVERAGE_BUILD) --reuse $(BUILD)/test --nsym $(COVERAGE_NSYM) \
	  --jobs $(COVERAGE_JOBS) --report
