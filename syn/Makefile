# ASAP7 synthesis of the default build and unit-by-unit layout through the OpenROAD flow

ROOT := $(abspath ..)
WORK := $(ROOT)/build/syn
UNIT ?= inu_top
UNITS := inu_rx inu_stg inu_mem inu_mrg inu_tnr inu_snr inu_stat inu_csr
# A unit too large to route in the machine's memory is laid out as its partitions, each a
# module that its top instantiates, laid out as its own top with the unit's port budgets
PARTITIONS_inu_tnr := inu_tnr_front inu_tnr_back inu_tnr_ctrl
PARTITIONS_inu_snr := inu_snr_front inu_snr_range inu_snr_mean
PARTITIONS_inu_csr := inu_csr_bus inu_csr_sets_filter inu_csr_sets_input
PARTITIONS := $(strip $(foreach u,$(UNITS),$(PARTITIONS_$(u))))
LAYOUTS := $(foreach u,$(UNITS),$(or $(PARTITIONS_$(u)),$(u)))
PNR_TOPS := $(UNITS) $(PARTITIONS)
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) UNIT=$(1)

# Yosys's abc stalls under a long TMPDIR
export TMPDIR = /tmp

# A tool that fails inside a pipe into tee must fail the recipe
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

RESULTS := $(WORK)/results/asap7/inuvik/inu_top
REPORTS := $(WORK)/reports/asap7/inuvik/inu_top

GLS_NETLIST ?= $(RESULTS)/1_2_yosys.v
CELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: synth pnr gls check-flow

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not name an OpenROAD flow"; exit 1; }

synth: check-flow
	mkdir -p $(WORK)
	REPO_ROOT=$(ROOT) PATHS_OUT=$(WORK)/port_paths.txt UNITS="$(UNITS) $(PARTITIONS)" \
	  yosys -q -c $(ROOT)/syn/port_paths.tcl
	$(call ORFS,inu_top) synth
	LIBS="$$($(call ORFS,inu_top) print-LIB_FILES | sed -n 's/^LIB_FILES *[:=] *//p')" \
	  NETLIST=$(RESULTS)/1_2_yosys.v SDC=$(ROOT)/syn/constraint.sdc \
	  sta -no_init -exit $(ROOT)/syn/sta.tcl | tee $(WORK)/sta.log
	python3 $(ROOT)/syn/report.py synth --partitions "$(PARTITIONS)" $(REPORTS)/synth_stat.txt \
	  $(WORK)/sta.log $(WORK)/port_paths.txt $(ROOT)/doc/architecture.rst

# Each unit or partition as its own top to a routed layout, then the timing of both corners;
# without UNIT every unit, and the partitions in place of a partitioned unit
PNR_UNITS := $(if $(filter-out inu_top,$(UNIT)),$(UNIT),$(LAYOUTS))
NUM_CORES ?= $(shell nproc)

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 $(ROOT)/syn/report.py pnr --partitions "$(PARTITIONS)" $(WORK) $(PNR_UNITS)

pnr-%: check-flow
	@case " $(PNR_TOPS) " in *" $* "*) ;; *) echo "UNIT must be one of: $(PNR_TOPS)"; exit 1;; esac
	mkdir -p $(WORK)
	$(call ORFS,$*) NUM_CORES=$(NUM_CORES) route
	$(call ORFS,$*) NUM_CORES=$(NUM_CORES) finish
	$(call ORFS,$*) RUN_SCRIPT=$(ROOT)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=6_sta run

# Gate-level check of the netlist that make synth wrote, in Icarus: reset from unknown state,
# then the smoke case against the reference model
gls:
	bash $(ROOT)/syn/sim/gls.sh $(GLS_NETLIST) $(CELL_MODELS) $(ROOT)/build/gls
