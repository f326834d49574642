# Inuvik-ISP build and sign-off targets

SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD ?= build
FLIST := rtl/inu.f
TOP := inu_top
JOBS ?= $(shell nproc)

# Shipped builds: MAX_WIDTH IN_BITS MAX_STAGGER
BUILDS := 3840_12_64 1280_10_8 4096_14_64
params = -GMAX_WIDTH=$(word 1,$(subst _, ,$(1))) -GIN_BITS=$(word 2,$(subst _, ,$(1))) -GMAX_STAGGER=$(word 3,$(subst _, ,$(1)))

.PHONY: all lint elab test coverage formal mutants synth pnr gls model clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

# The second Verilator run drops the assertions as synthesis does. Signals read only by
# assertions are then unused, so that run waives UNUSEDSIGNAL; the first run checks them.
lint-%:
	@echo "lint $*"
	verilator --lint-only -Wall lint/verilator.vlt -f $(FLIST) --top-module $(TOP) $(call params,$*)
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -DSYNTHESIS lint/verilator.vlt -f $(FLIST) --top-module $(TOP) $(call params,$*)
	slang -q -f $(FLIST) --top $(TOP) $(call params,$*)

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	scripts/elab.sh $(TOP) "$(call params,$*)" $(BUILD)/elab/$*.log

# One instrumented run gives the test verdicts and the coverage. coverage reports on the
# last full run of test when it ran on the same tree, and runs the tests itself otherwise.
test:
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage

coverage:
	python3 scripts/run_tests.py --jobs $(JOBS) --report --reuse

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
