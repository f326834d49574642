# ASAP7 synthesis and layout of the default build through the OpenROAD flow

ROOT := $(abspath ..)
WORK := $(ROOT)/build/syn
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(WORK)

# Yosys's abc stalls under a long TMPDIR
export TMPDIR = /tmp

RESULTS := $(WORK)/results/asap7/inuvik/base
REPORTS := $(WORK)/reports/asap7/inuvik/base

.PHONY: synth pnr check-flow

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not name an OpenROAD flow"; exit 1; }

synth: check-flow
	mkdir -p $(WORK)
	$(ORFS) synth
	LIBS="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES *[:=] *//p')" \
	  NETLIST=$(RESULTS)/1_2_yosys.v SDC=$(ROOT)/syn/constraint.sdc \
	  sta -no_init -exit $(ROOT)/syn/sta.tcl | tee $(WORK)/sta.log
	python3 $(ROOT)/syn/report.py $(REPORTS)/synth_stat.txt $(WORK)/sta.log

pnr: check-flow
	mkdir -p $(WORK)
	$(ORFS) NUM_CORES=$$(nproc) route
	$(ORFS) finish
