# UNIT selects the top: inu_top for make synth, one unit for make pnr
UNIT ?= inu_top
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = inuvik
export FLOW_VARIANT = $(UNIT)
export PLATFORM = asap7

export REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|$(REPO_ROOT)/\1|p' $(REPO_ROOT)/rtl/inu.f)
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/common
export VERILOG_DEFINES = -D INU_ASAP7_MACROS
export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# The whole top keeps its eight units apart, so make synth can report area per unit
ifeq ($(UNIT),inu_top)
export SYNTH_KEEP_MODULES = $(foreach u,rx stg mem mrg tnr snr stat csr,inu_$(u)$$inu_top.u_$(u))
endif
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

FAKE_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeram_32x46 fakeram_64x20 \
  fakeram_64x22 fakeram_256x64 fakeram_256x128 fakeram_512x8 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(FAKE_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
# A die sized by cells alone is too small for the 1,400 pins of inu_rx and for the 166.6 um
# tall short-FIFO macro of inu_stg, so these two units get a lower utilization
ifeq ($(UNIT),inu_rx)
export CORE_UTILIZATION = 30
endif
ifeq ($(UNIT),inu_stg)
export CORE_UTILIZATION = 25
endif
# Hold is repaired before detailed routing on estimated wires; the margin keeps the routed
# result clear of the small residue that real wires bring at the fast corner.
export HOLD_SLACK_MARGIN = 10
# In inu_mrg the routed wires at BC took up to 18.5 ps more hold than the estimate (paths from
# its settings registers into the metric pipeline and into the window's macros), so it repairs
# to a larger margin. Its setup slack after routing was over 500 ps.
ifeq ($(UNIT),inu_mrg)
export HOLD_SLACK_MARGIN = 40
endif
# inu_stg met hold at BC by 9 ps at 10 ps, and after the frame numbers were added its routed
# wires left paths from the read data inputs into the read FIFO's macros 9.4 ps short, so it
# takes the same margin. Its setup slack after routing was 112 ps at WC.
ifeq ($(UNIT),inu_stg)
export HOLD_SLACK_MARGIN = 40
endif
# The flow stops hold repair when new buffers reach 20% of the cells or after 10,000 passes. A
# unit as its own top has hundreds of input ports, most of them straight into a register, so
# syn/platform.tcl raises both limits.
override export PLATFORM_TCL = $(REPO_ROOT)/syn/platform.tcl
export HOLD_BUFFER_PERCENT = 60
export HOLD_MAX_PASSES = 40000
export PLACE_DENSITY = 0.55
# At 44% and this density the first pass of detailed routing of inu_csr, whose selects are
# dense multiplexers, left 13,889 violations, so inu_csr spreads its cells. Its two context
# partitions hold those selects and the contexts behind them, so they spread theirs as well.
ifneq ($(filter $(UNIT),inu_csr inu_csr_sets_filter inu_csr_sets_input),)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.40
endif
# Pins sit one track apart to fit the perimeter of a die sized by its cells.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# The macro placer puts the macros of inu_stg against the left and bottom edges and the lower
# right corner, and the hold buffers of pins placed between them found no room in clock-tree
# synthesis (DPL-0036), so its pins take the top edge and the right edge above those macros.
# Packed one track apart there, they overflowed the global router's capacity of the edge
# cells of the right edge (GRT-0116, 7 on 6), so they sit two tracks apart.
ifeq ($(UNIT),inu_stg)
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
export PLACE_PINS_ARGS += -exclude left:* -exclude bottom:* -exclude right:0-45
endif
export PRE_IO_PLACEMENT_TCL = $(REPO_ROOT)/syn/io_clock.tcl
