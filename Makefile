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
ADCCAL_F   := rtl/erx_adccal.f
ADCCAL_NSLICE := 128 16 4
# erx_adccal estimates 16 slices at a time in the product and all of them
# in the smaller builds.
adccal_g = $(if $(filter 128,$(1)),16,$(1))
# The job count is the machine's core count. nproc honours OMP_NUM_THREADS,
# which this file exports as 1 below, so it is asked without it, once.
JOBS       ?= $(JOBS_CORES)
JOBS_CORES := $(shell env -u OMP_NUM_THREADS -u OMP_THREAD_LIMIT nproc)

export TMPDIR := /tmp

# Tests run side by side, one core each. One BLAS thread per process keeps
# them from competing and keeps float sums the same on every machine.
export OPENBLAS_NUM_THREADS ?= 1
export OMP_NUM_THREADS      ?= 1

# Verilator's C++ goes through ccache where it is installed. The cache sits in
# the build folder, and its sloppiness lets Verilator's precompiled headers and
# freshly written headers be cached at all.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE          := $(CCACHE)
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint test targets elab venv mutants mutants-ci sva-planted clean

all: lint test elab

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

# Verilator -Wall and slang on every shipped build size. The checks run side
# by side, each into its own log, which is printed in order afterwards. A check
# whose log is missing has failed.
LINT_LOGS := $(foreach n,$(LINT_NSYM),$(BUILD)/lint/verilator_$(n).log $(BUILD)/lint/slang_$(n).log) \
  $(foreach n,$(ADCCAL_NSLICE),$(BUILD)/lint/adccal_verilator_$(n).log $(BUILD)/lint/adccal_slang_$(n).log)

lint:
	@rm -rf $(BUILD)/lint; mkdir -p $(BUILD)/lint
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(LINT_LOGS) >/dev/null 2>&1
	@status=0; for n in $(LINT_NSYM); do for tool in verilator slang; do \
	  echo "lint: $$tool NSYM=$$n"; log=$(BUILD)/lint/$${tool}_$$n.log; \
	  if [ -f $$log ]; then cat $$log; else cat $$log.failed 2>/dev/null; status=1; fi; \
	done; done; \
	for n in $(ADCCAL_NSLICE); do for tool in verilator slang; do \
	  echo "lint: $$tool erx_adccal NSLICE=$$n"; log=$(BUILD)/lint/adccal_$${tool}_$$n.log; \
	  if [ -f $$log ]; then cat $$log; else cat $$log.failed 2>/dev/null; status=1; fi; \
	done; done; \
	[ $$status -eq 0 ] && echo "lint: passed"

$(BUILD)/lint/verilator_%.log:
	@$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module erx_lane -GNSYM=$* >$@.failed 2>&1
	@mv $@.failed $@

$(BUILD)/lint/slang_%.log:
	@$(SLANG) -q -Irtl/include -f $(RTL_F) --top erx_lane -G NSYM=$* >$@.failed 2>&1
	@mv $@.failed $@

$(BUILD)/lint/adccal_verilator_%.log:
	@$(VERILATOR) --lint-only -Wall -Irtl/include -f $(ADCCAL_F) --top-module erx_adccal \
	  -GNSLICE=$* -GG=$(call adccal_g,$*) >$@.failed 2>&1
	@mv $@.failed $@

$(BUILD)/lint/adccal_slang_%.log:
	@$(SLANG) -q -Irtl/include -f $(ADCCAL_F) --top erx_adccal -G NSLICE=$* -G G=$(call adccal_g,$*) >$@.failed 2>&1
	@mv $@.failed $@

# Self-checking unit and top-level tests against the bit-true model. The
# build carries coverage, and make coverage reads the data of this run.
test: venv
	$(PY) dv/run_tests.py --jobs $(JOBS) --coverage

# Port paths: every output of a unit is driven from its own flops, so the
# unit-by-unit layout times no path through two units. The input cone of
# each output, stopped at sequential cells, must reach no input port but the
# clock and rst_n. erx_adccal_loop is not listed, because its RAM, trim-port
# and register-file paths stay inside erx_adccal, which is laid out whole.
PORT_UNITS := erx_ffe erx_mlse erx_mlse_window erx_mlse_metric erx_cdr \
  erx_adapt erx_seq erx_mon erx_csr
ADCCAL_PORT_UNITS := erx_adccal erx_adccal_est erx_adccal_trim erx_adccal_csr \
  erx_adccal_ram
PORT_CONE := select -assert-none o:* %cie* i:* %i w:clk w:rst_n %u %d

# Yosys elaboration: no latch, loop, undriven or multiply driven net. The
# sizes run side by side as in lint.
ELAB_NSYM := 4 16 128
ELAB_LOGS := $(foreach n,$(ELAB_NSYM),$(BUILD)/elab/elab_$(n).log) \
  $(foreach n,$(ADCCAL_NSLICE),$(BUILD)/elab/adccal_elab_$(n).log) \
  $(foreach u,$(PORT_UNITS) $(ADCCAL_PORT_UNITS),$(BUILD)/elab/ports_$(u).log)

elab:
	@rm -rf $(BUILD)/elab; mkdir -p $(BUILD)/elab
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(ELAB_LOGS) >/dev/null 2>&1
	@status=0; for n in $(ELAB_NSYM); do \
	  echo "elab: NSYM=$$n"; log=$(BUILD)/elab/elab_$$n.log; \
	  if [ -f $$log.passed ]; then cat $$log.passed; else cat $$log.failed 2>/dev/null; status=1; fi; \
	done; \
	for n in $(ADCCAL_NSLICE); do \
	  echo "elab: erx_adccal NSLICE=$$n"; log=$(BUILD)/elab/adccal_elab_$$n.log; \
	  if [ -f $$log.passed ]; then cat $$log.passed; else cat $$log.failed 2>/dev/null; status=1; fi; \
	done; \
	for u in $(PORT_UNITS) $(ADCCAL_PORT_UNITS); do \
	  echo "elab: port paths of $$u"; log=$(BUILD)/elab/ports_$$u.log; \
	  if [ -f $$log.passed ]; then cat $$log.passed; else cat $$log.failed 2>/dev/null; status=1; fi; \
	done; \
	[ $$status -eq 0 ] && echo "elab: passed"

$(BUILD)/elab/elab_%.log:
	@$(YOSYS) -q -l $@ -p "read_slang -G NSYM=$* --top erx_lane -f $(RTL_F); \
	  hierarchy -check -top erx_lane; proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  opt_clean; check -assert" >$@.failed 2>&1
	@mv $@.failed $@.passed

$(BUILD)/elab/adccal_elab_%.log:
	@$(YOSYS) -q -l $@ -p "read_slang -G NSLICE=$* -G G=$(call adccal_g,$*) --top erx_adccal -f $(ADCCAL_F); \
	  hierarchy -check -top erx_adccal; proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  opt_clean; check -assert" >$@.failed 2>&1
	@mv $@.failed $@.passed

$(foreach u,$(PORT_UNITS),$(BUILD)/elab/ports_$(u).log): $(BUILD)/elab/ports_%.log:
	@$(YOSYS) -q -l $@ -p "read_slang -G NSYM=16 --top $* -f $(RTL_F); proc; opt_clean; \
	  $(PORT_CONE)" >$@.failed 2>&1
	@mv $@.failed $@.passed

$(foreach u,$(ADCCAL_PORT_UNITS),$(BUILD)/elab/ports_$(u).log): $(BUILD)/elab/ports_%.log:
	@$(YOSYS) -q -l $@ -p "read_slang -G NSLICE=16 -G G=16 --top $* -f $(ADCCAL_F); proc; opt_clean; \
	  $(PORT_CONE)" >$@.failed 2>&1
	@mv $@.failed $@.passed

# Target measurements on the full-size lane (NSYM = 128), then the
# calibration's convergence at NSLICE = 16 with a bit-exact run at
# NSLICE = 128, its residuals at NSLICE = 128 on its rules in Python, and its
# SNR test beside a lane. Each step runs even if the one before it failed.
targets: venv
	@status=0; \
	$(PY) dv/tests/run_top.py --nsym 128 --build $(BUILD)/top128 --jobs $(JOBS) --long-only || status=1; \
	$(PY) dv/tests/run_adccal.py --build $(BUILD)/adccal --jobs $(JOBS) --long-only || status=1; \
	$(PY) dv/model/adccal_targets.py --nslice 128 --jobs $(JOBS) || status=1; \
	$(PY) dv/tests/run_top.py --nsym 16 --build $(BUILD)/top_cosim --jobs $(JOBS) \
	  --extra dv/tb/erx_adccal_cosim.f adccal_snr_14db || status=1; \
	exit $$status

# Mutants: every row, or in CI the units whose rows are all killed, proved or waived
MUTANT_UNITS_ADCCAL := adccal_est adccal_loop adccal_trim adccal_csr
MUTANT_UNITS_CI := ffe mlse cdr adapt seq mon csr $(MUTANT_UNITS_ADCCAL)
mutants: venv
	$(PY) dv/mutants/mutants.py run ffe mlse cdr adapt seq mon csr $(MUTANT_UNITS_ADCCAL) --jobs $(JOBS)

mutants-ci: venv
	$(PY) dv/mutants/mutants.py run $(MUTANT_UNITS_CI) --jobs $(JOBS)

# Each deliberate bug of dv/sva/planted.tsv must fire its lane assertion
sva-planted: venv
	$(PY) dv/sva/planted.py --jobs $(JOBS)

-include syn/syn.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/proofs.mk

clean:
	rm -rf $(BUILD)
