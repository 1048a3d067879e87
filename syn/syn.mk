# SYNTHESIS AND LAYOUT
SYN_DESIGN  ?= erx_lane
SYN_NSYM    ?= 128
SYN_NSLICE  ?= 128
SYN_BUILD   := $(BUILD)/synth
SYN_CONFIG  := $(CURDIR)/syn/config.mk
STA         ?= sta
PNR_BUILD   := $(BUILD)/pnr
PNR_UNITS   ?= erx_csr erx_mon erx_seq erx_cdr erx_ffe erx_adapt erx_mlse_window \
               erx_mlse_metric erx_adccal
PNR_NSYM    ?= 4
PNR_NSLICE  ?= 128
PNR_CORES   ?= $(JOBS_CORES)

# The units are kept whole for the report and the window for its count. The
# FFE tap copies, the MLSE expected-level copies and the soft-reset copies are
# kept too, or synthesis merges the replicated registers back into one and
# undoes their fan-out split.
SYN_KEEP_erx_lane := erx_ffe erx_mlse erx_cdr erx_adapt erx_seq erx_mon erx_csr \
            erx_mlse_window erx_ffe_tap_replica erx_mlse_expected_copy \
            erx_soft_rst_pipe
SYN_PARAMS_erx_lane  = NSYM=$(SYN_NSYM)
SYN_REPORT_erx_lane :=

# erx_adccal takes the same scripts, constraints and corners. It has no
# replicated slice or required stage of the lane's to report.
SYN_KEEP_erx_adccal := erx_adccal_est erx_adccal_loop erx_adccal_trim erx_adccal_csr
SYN_PARAMS_erx_adccal = NSLICE=$(SYN_NSLICE) G=$(call adccal_g,$(SYN_NSLICE))
SYN_REPORT_erx_adccal := --slices --stages

SYN_KEEP = $(SYN_KEEP_$(SYN_DESIGN))

# Libraries, excluded cells, clock period and abc constraints come from the
# layout flow itself, so that both targets see the same corners and cells.
SYN_ORFS_VAR = $(MAKE) -s --no-print-directory -C $(FLOW_HOME) \
               DESIGN_CONFIG=$(SYN_CONFIG) print-$(1) | sed 's/^$(1): //'

.PHONY: synth_flow_home
synth_flow_home:
	@test -n "$(FLOW_HOME)" -a -d "$(FLOW_HOME)/platforms/asap7" || \
	  { echo "FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

synth: synth_flow_home
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_BUILD)/stat.json $(SYN_BUILD)/sta_*.txt $(SYN_BUILD)/paths_*.txt
	@set -e; \
	wc_libs="$$($(call SYN_ORFS_VAR,WC_LIB_FILES))"; \
	bc_libs="$$($(call SYN_ORFS_VAR,BC_LIB_FILES))"; \
	dont_use="$$($(call SYN_ORFS_VAR,DONT_USE_CELLS))"; \
	period="$$($(call SYN_ORFS_VAR,ABC_CLOCK_PERIOD_IN_PS))"; \
	driver="$$($(call SYN_ORFS_VAR,ABC_DRIVER_CELL))"; \
	load="$$($(call SYN_ORFS_VAR,ABC_LOAD_IN_FF))"; \
	keep_cost="$$($(call SYN_ORFS_VAR,SYNTH_MINIMUM_KEEP_SIZE))"; \
	for value in "$$wc_libs" "$$bc_libs" "$$period" "$$driver" "$$load" "$$keep_cost"; do \
	  test -n "$$value" || { echo "synth: a layout flow setting is empty"; exit 1; }; \
	done; \
	echo "synth: $(SYN_DESIGN) at $(SYN_PARAMS_$(SYN_DESIGN))"; \
	SYN_TOP=$(SYN_DESIGN) SYN_PARAMS="$(SYN_PARAMS_$(SYN_DESIGN))" SYN_OUT=$(SYN_BUILD) \
	SYN_RTL_F=rtl/$(SYN_DESIGN).f \
	SYN_LIBERTY="$$wc_libs" SYN_DONT_USE="$$dont_use" SYN_PERIOD="$$period" \
	SYN_DRIVER="$$driver" SYN_LOAD="$$load" SYN_KEEP_COST="$$keep_cost" \
	SYN_KEEP="$(SYN_KEEP)" SYN_EXTRA_MAP=$(FLOW_HOME)/platforms/common/lcu_kogge_stone.v \
	  $(YOSYS) -q -l $(SYN_BUILD)/yosys.log -c syn/synth.tcl; \
	for corner in WC BC; do \
	  echo "synth: timing at $$corner"; \
	  libs=$$([ $$corner = WC ] && echo "$$wc_libs" || echo "$$bc_libs"); \
	  STA_CORNER=$$corner STA_OUT=$(SYN_BUILD) STA_LIBERTY="$$libs" \
	  STA_NETLIST=$(SYN_BUILD)/netlist.v STA_TOP=$(SYN_DESIGN) STA_SDC=syn/erx_lane.sdc \
	    $(STA) -no_splash -exit syn/sta.tcl > $(SYN_BUILD)/sta_$$corner.log 2>&1 || \
	    { tail -20 $(SYN_BUILD)/sta_$$corner.log; exit 1; }; \
	done
	@set -o pipefail; python3 syn/report.py $(SYN_BUILD) $(SYN_REPORT_$(SYN_DESIGN)) | tee $(SYN_BUILD)/report.txt

synth-adccal:
	@$(MAKE) --no-print-directory synth SYN_DESIGN=erx_adccal SYN_BUILD=$(BUILD)/synth_adccal

# LAYOUT
# Each block runs the stock flow alone in its own work folder, one after the
# other. A block that fails a step does not stop the others, and the table is
# read from the reports of every block listed.
# The neighbour's clock latency from clock-tree synthesis on is taken from
# this block's own tree. The tree is therefore built once on the placement
# with no timing repair and no neighbour latency, in the work folder's
# measure/ folder, and its insertion delays then join the constraints of the
# real clock-tree step (erx_lane_cts.sdc).
PNR_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$$unit \
           ERX_NSYM=$(PNR_NSYM) ERX_NSLICE=$(PNR_NSLICE) NUM_CORES=$(PNR_CORES) \
           WORK_HOME=$$work

pnr: synth_flow_home
	@failed=""; for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  work=$(abspath $(PNR_BUILD))/$$unit; \
	  measure=$$work/measure; \
	  results=$$work/results/asap7/$$unit/base; \
	  mkdir -p $$measure/results $$measure/logs $$measure/reports; \
	  rm -f $$work/flow_status.txt; \
	  commit=$$(git rev-parse --short HEAD); \
	  test -z "$$(git status --porcelain rtl syn)" || commit="$$commit+modified"; \
	  echo $$commit > $$work/rtl_commit.txt; \
	  echo "NSYM $(PNR_NSYM) NSLICE $(PNR_NSLICE)" > $$work/size.txt; \
	  { $(PNR_FLOW) place && \
	    cp $$results/3_place.odb $$results/3_place.sdc $$measure/results/ && \
	    $(PNR_FLOW) RESULTS_DIR=$$measure/results LOG_DIR=$$measure/logs \
	      REPORTS_DIR=$$measure/reports ERX_CTS_MEASURE=1 SKIP_CTS_REPAIR_TIMING=1 \
	      do-4_1_cts && \
	    $(PNR_FLOW) ERX_CTS_INSERTION=$$measure/reports/4_erx_insertion.txt finish; } && \
	    echo passed > $$work/flow_status.txt || \
	    { echo failed > $$work/flow_status.txt; failed="$$failed $$unit"; }; \
	done; \
	test -z "$$failed" || echo "pnr: a flow step failed in$$failed"
	@set -o pipefail; python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_UNITS) | tee $(PNR_BUILD)/report.txt

.PHONY: synth synth-adccal pnr

# GATE-LEVEL CHECK
# The lane netlist at NSYM = 4 from make synth runs the gate testbench in
# Icarus from unknown state. The same testbench runs on the RTL first, and
# the per-cycle output traces of both runs must be equal.
GATE_BUILD  := $(BUILD)/gate
GATE_NSYM   := 4
GATE_CELLS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RTL     = $(filter %.v,$(shell cat $(RTL_F)))
IVERILOG    ?= iverilog
VVP         ?= vvp

gate: synth_flow_home
	@$(MAKE) --no-print-directory synth SYN_NSYM=$(GATE_NSYM) SYN_BUILD=$(GATE_BUILD)/synth
	@set -e; \
	$(IVERILOG) -g2005 -I rtl/include -P erx_gate_tb.NSYM=$(GATE_NSYM) -s erx_gate_tb \
	  -o $(GATE_BUILD)/rtl.vvp dv/gate/erx_gate_tb.v $(GATE_RTL); \
	$(IVERILOG) -g2005 -I rtl/include -P erx_gate_tb.NSYM=$(GATE_NSYM) -D ERX_GATE -s erx_gate_tb \
	  -o $(GATE_BUILD)/gate.vvp dv/gate/erx_gate_tb.v dv/gate/fakeregfile_128x64.v \
	  $(GATE_BUILD)/synth/netlist.v $(GATE_CELLS); \
	for model in rtl gate; do \
	  echo "gate: $$model run"; \
	  $(VVP) -n $(GATE_BUILD)/$$model.vvp +trace=$(GATE_BUILD)/trace_$$model.txt \
	    > $(GATE_BUILD)/$$model.log 2>&1 || true; \
	  grep -q "^TEST PASSED" $(GATE_BUILD)/$$model.log || \
	    { grep -m 20 "^ERROR\|^TEST" $(GATE_BUILD)/$$model.log; echo "gate: $$model run failed"; exit 1; }; \
	done; \
	cmp $(GATE_BUILD)/trace_rtl.txt $(GATE_BUILD)/trace_gate.txt || \
	  { echo "gate: netlist outputs differ from the RTL"; exit 1; }; \
	echo "gate: passed"

.PHONY: gate
