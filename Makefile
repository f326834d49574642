# Inuvik-ISP build and sign-off targets

SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD ?= build
FLIST := rtl/inu.f
TOP := inu_top
JOBS ?= $(shell nproc)

# Default build, the two ends of the tested ranges and one build in between, each named
# MAX_WIDTH_IN_BITS_MAX_STAGGER
BUILDS := 3840_12_64 1280_10_8 4096_14_64 2686_13_37
params = -GMAX_WIDTH=$(word 1,$(subst _, ,$(1))) -GIN_BITS=$(word 2,$(subst _, ,$(1))) -GMAX_STAGGER=$(word 3,$(subst _, ,$(1)))

.PHONY: all lint lint-verible elab test tiling coverage formal mutants synth pnr gls model clean

all: lint elab test

# Stand-in models of the ASAP7 macros, for the builds that map the RAM wrappers to macros
MACRO_MODELS := syn/sim/fakeram_models.sv

lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-macros-,$(BUILDS)) lint-verible

# Every RTL file as verible-verilog-format writes it, and verible-verilog-lint's default rules
RTL_FILES = $(shell sed -n 's|^\(rtl/.*\.sv\)$$|\1|p' $(FLIST))

lint-verible:
	@echo "verible format and lint"
	@status=0; for f in $(RTL_FILES); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "$$f: not in Verible format"; status=1; }; \
	done; exit $$status
	verible-verilog-lint $(RTL_FILES)

# The second Verilator run drops the assertions as synthesis does. Signals read only by
# assertions are then unused, so that run waives UNUSEDSIGNAL; the first run checks them.
lint-%:
	@echo "lint $*"
	verilator --lint-only -Wall lint/verilator.vlt -f $(FLIST) --top-module $(TOP) $(call params,$*)
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -DSYNTHESIS lint/verilator.vlt -f $(FLIST) --top-module $(TOP) $(call params,$*)
	slang -q -f $(FLIST) --top $(TOP) $(call params,$*)

lint-macros-%:
	@echo "lint $* with ASAP7 macros"
	verilator --lint-only -Wall -DINU_ASAP7_MACROS lint/verilator.vlt -f $(FLIST) $(MACRO_MODELS) --top-module $(TOP) $(call params,$*)
	slang -q -DINU_ASAP7_MACROS -f $(FLIST) $(MACRO_MODELS) --top $(TOP) $(call params,$*)

elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-macros-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $(TOP) "$(call params,$*)" $(BUILD)/elab/$*.log

elab-macros-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $(TOP) "$(call params,$*)" $(BUILD)/elab/macros_$*.log $(MACRO_MODELS)

# One instrumented run gives the test verdicts and the coverage. coverage reports on the
# last full run of test when it ran on the same tree, and runs the tests itself otherwise.
test:
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage

coverage:
	python3 scripts/run_tests.py --jobs $(JOBS) --report --reuse

# The macro tilings of every RAM shape of the shipped builds; make test runs it as well
tiling:
	python3 scripts/run_tests.py --test unit/ram_tiling --build-dir $(BUILD)/tiling

formal:
	$(MAKE) -C formal

mutants:
	python3 scripts/mutants.py run

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

gls:
	$(MAKE) -C syn gls

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)
