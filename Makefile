# Espoo-RXDSP lane: lint, test, elab, synth, pnr, formal and mutants.

SHELL      := /bin/bash
BUILD      := build
VENV       := $(BUILD)/venv
PY         := $(VENV)/bin/python
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
RTL_F      := rtl/erx_lane.f
LINT_NSYM  := 128 16 8 4
JOBS       ?= $(shell nproc)

export TMPDIR := /tmp

.PHONY: all lint test targets elab venv mutants mutants-ci sva-planted clean

all: lint test elab

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

# Verilator -Wall and slang on every shipped build size
lint:
	@set -e; for n in $(LINT_NSYM); do \
	  echo "lint: verilator NSYM=$$n"; \
	  $(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module erx_lane -GNSYM=$$n; \
	  echo "lint: slang NSYM=$$n"; \
	  $(SLANG) -q -Irtl/include -f $(RTL_F) --top erx_lane -G NSYM=$$n; \
	done
	@echo "lint: passed"

# Self-checking unit and top-level tests against the bit-true model
test: venv
	$(PY) dv/run_tests.py --jobs $(JOBS)

# Yosys elaboration: no latch, loop, undriven or multiply driven net
ELAB_NSYM := 4 16 128
elab:
	@mkdir -p $(BUILD)
	@set -e; for n in $(ELAB_NSYM); do \
	  echo "elab: NSYM=$$n"; \
	  $(YOSYS) -q -l $(BUILD)/elab_$$n.log -p "read_slang -G NSYM=$$n --top erx_lane -f $(RTL_F); \
	    hierarchy -check -top erx_lane; proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    opt_clean; check -assert"; \
	done
	@echo "elab: passed"

# Target measurements on the full-size lane (NSYM = 128)
targets: venv
	$(PY) dv/tests/run_top.py --nsym 128 --build $(BUILD)/top128 --jobs $(JOBS) --long-only

# Mutants: every row, or in CI the units whose rows are all killed, proved or waived
MUTANT_UNITS_CI := ffe mlse cdr mon csr
mutants: venv
	$(PY) dv/mutants/mutants.py run ffe mlse cdr adapt seq mon csr --jobs 4

mutants-ci: venv
	$(PY) dv/mutants/mutants.py run $(MUTANT_UNITS_CI) --jobs 4

# Each deliberate bug of dv/sva/planted.tsv must fire its lane assertion
sva-planted: venv
	$(PY) dv/sva/planted.py

-include syn/syn.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/proofs.mk

clean:
	rm -rf $(BUILD)
