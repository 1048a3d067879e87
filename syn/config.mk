export PLATFORM         = asap7
export DESIGN_NAME     ?= erx_lane
export DESIGN_NICKNAME  = $(DESIGN_NAME)

ERX_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# SOURCES
export VERILOG_FILES        = $(addprefix $(ERX_HOME)/,$(filter %.v,$(shell cat $(ERX_HOME)/rtl/erx_lane.f)))
export VERILOG_INCLUDE_DIRS = $(ERX_HOME)/rtl/include
export VERILOG_DEFINES      = -D ERX_ASAP7_MACRO
export SDC_FILE             = $(ERX_HOME)/syn/erx_lane.sdc

# Units whose size follows NSYM are laid out at NSYM = 4. The others keep
# their default parameters.
export ERX_NSYM ?= 4
ifneq ($(filter $(DESIGN_NAME),erx_lane erx_ffe erx_mlse erx_mlse_metric erx_cdr erx_adapt erx_mon),)
export VERILOG_TOP_PARAMS = NSYM $(ERX_NSYM)
endif

# erx_mlse is laid out as its window and the rest (erx_mlse_metric). The
# window takes the segment length that erx_mlse picks at ERX_NSYM (4 at
# NSYM = 4, else 8).
ifeq ($(DESIGN_NAME),erx_mlse_window)
export VERILOG_TOP_PARAMS = SEG $(if $(filter 4,$(ERX_NSYM)),4,8)
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HISTOGRAM RAM
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
# Square core side in um, from the cell area that this flow's own synthesis
# gives at NSYM = 4 (product parameters for erx_seq and erx_csr), at about
# 45 % utilization. erx_mon also holds the 8.4 x 33.6 um register file.
# erx_seq is the exception. With the Centre step it has 20,540 cells and
# 2,524 um2, which fill 62 % of a 64 um core, so global placement raises its
# target density from 0.55 to 0.71. That core still routes globally with no
# overflow (M2 at 42 % of its tracks).
# erx_csr is sized by its 2,779 pins, not by its 1,620 um2 of cells. Pins
# are placed at least two tracks apart. On M4 and M5 alone a 70 um core had
# slots for barely more than its pins, and a 140 um core, which halves that,
# left detailed routing a tenth through its first pass after 4 minutes and
# 4.3 GB, since the long pin nets and the power grid of an empty core scale
# with its area. Its pins therefore also go on M6 and M7, so that an 80 um
# core has 6,000 slots (46 % taken), and the first pass there takes 18
# minutes at 5.5 GB. erx_mlse_metric (3,145 pins, 3,943 um2) is sized the
# same way. The window of erx_mlse has 2,697 pins and keeps a 140 um core on
# M4 and M5.
ERX_CORE_erx_ffe   = 114
ERX_CORE_erx_mlse  = 150
ERX_CORE_erx_adapt = 112
ERX_CORE_erx_cdr   = 38
ERX_CORE_erx_seq   = 64
ERX_CORE_erx_mon   = 62
ERX_CORE_erx_csr   = 80
ERX_CORE_erx_mlse_window = 140
ERX_CORE_erx_mlse_metric = 96

ifneq ($(filter $(DESIGN_NAME),erx_csr erx_mlse_metric),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

ERX_CORE := $(ERX_CORE_$(DESIGN_NAME))
ifneq ($(ERX_CORE),)
export CORE_AREA     = 2 2 $(shell echo $$(( $(ERX_CORE) + 2 ))) $(shell echo $$(( $(ERX_CORE) + 2 )))
export DIE_AREA      = 0 0 $(shell echo $$(( $(ERX_CORE) + 4 ))) $(shell echo $$(( $(ERX_CORE) + 4 )))
endif
export PLACE_DENSITY = 0.55

# REPAIR MARGINS
# Hold of the lane units is repaired to 40 ps and setup to 20 ps at
# clock-tree synthesis and global routing, and signed off at zero. Repaired
# to zero, the BC hold of the erx_cdr and erx_seq outputs, which must hold
# past the neighbour's latest latency, came out of detailed routing 23 and
# 31 ps short. erx_adccal keeps the flow's default, because it already takes
# 8,455 hold buffers and its routing is limited by memory.
ifneq ($(DESIGN_NAME),erx_adccal)
export HOLD_SLACK_MARGIN  ?= 40
export SETUP_SLACK_MARGIN ?= 20
endif

# HOLD BUFFER LIMIT
# The ports of erx_mon and erx_csr hold past the neighbour's latest latency,
# which is taken over both corners, so most of their flops take hold buffers.
# The flow's repair stops at 20 % of the instances (RSZ-0060), short of what
# these blocks need: erx_mon's 1,066 hold endpoints took 5,384 buffers at
# clock-tree synthesis, and erx_csr's 2,262 stopped after 3,088. The limit is
# raised for these two blocks, to the tool's highest value for erx_csr.
ERX_MAX_BUFFER_PERCENT_erx_mon = 60
ERX_MAX_BUFFER_PERCENT_erx_csr = 100
ifneq ($(ERX_MAX_BUFFER_PERCENT_$(DESIGN_NAME)),)
export ERX_MAX_BUFFER_PERCENT = $(ERX_MAX_BUFFER_PERCENT_$(DESIGN_NAME))
endif

# FLOW HOOKS
export PRE_FLOORPLAN_TCL  = $(ERX_HOME)/syn/pnr_floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(ERX_HOME)/syn/pnr_floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(ERX_HOME)/syn/pnr_final.tcl

# The neighbour's clock latency joins the constraints at clock-tree
# synthesis, and the tree's insertion delays are reported after it.
export PRE_CTS_TCL     = $(ERX_HOME)/syn/pnr_cts_pre.tcl
export POST_CTS_TCL    = $(ERX_HOME)/syn/pnr_cts_post.tcl
export ERX_CTS_SDC       = $(ERX_HOME)/syn/erx_lane_cts.sdc
export ERX_CTS_MEASURE   ?= 0
export ERX_CTS_INSERTION ?=

# ERX_ADCCAL
# The calibration block is laid out whole, at NSLICE = 128 with G = 16 by
# default, its two slice RAM halves on fakeregfile_128x64 macros. Below 128
# slices the RAM is the behavioral model in flops.
# Each core side gives about 45 % utilization for the cell area of make
# synth-adccal at that size, and the flow's own synthesis comes out a few
# percent larger (49 % placed at NSLICE = 128). At NSLICE = 128 that area is
# 7,767 um2 of cells plus the two 8.4 x 33.6 um macros with their halos, and
# the 1,005 pins take under a fifth of the M4 and M5 slots. At NSLICE = 16 it
# is 6,409 um2, of which 1,312 um2 are the RAM in flops, because the
# estimator keeps its group of 16 slices.
ifeq ($(DESIGN_NAME),erx_adccal)
export ERX_NSLICE ?= 128
export VERILOG_FILES = $(addprefix $(ERX_HOME)/,$(filter %.v,$(shell cat $(ERX_HOME)/rtl/erx_adccal.f)))
export VERILOG_TOP_PARAMS = NSLICE $(ERX_NSLICE) G $(if $(filter 128,$(ERX_NSLICE)),16,$(ERX_NSLICE))

ERX_ADCCAL_CORE_128 = 135
ERX_ADCCAL_CORE_16  = 120
ERX_ADCCAL_CORE := $(ERX_ADCCAL_CORE_$(ERX_NSLICE))
ifneq ($(ERX_ADCCAL_CORE),)
export CORE_AREA = 2 2 $(shell echo $$(( $(ERX_ADCCAL_CORE) + 2 ))) $(shell echo $$(( $(ERX_ADCCAL_CORE) + 2 )))
export DIE_AREA  = 0 0 $(shell echo $$(( $(ERX_ADCCAL_CORE) + 4 ))) $(shell echo $$(( $(ERX_ADCCAL_CORE) + 4 )))
endif
endif
