# Murphi models of the ring and reference ordering rules, checked with Rumur

SHELL := /bin/bash
ROOT := $(abspath ..)
OUT := $(ROOT)/build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS := -O2 -mcx16
THREADS ?= 4
TIMEOUT ?= 300

MODELS := stg_ring tnr_ref
# seeded faults that each model must catch (model:fault)
FAULTS := stg_ring:1 stg_ring:2 tnr_ref:1 tnr_ref:2

.PHONY: all check faults clean

all: check faults

check: $(addprefix $(OUT)/,$(addsuffix .pass,$(MODELS)))

faults: $(foreach f,$(FAULTS),$(OUT)/$(subst :,_fault,$(f)).caught)

$(OUT)/%.c: %.m | $(OUT)
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --colour off $< --output $@

$(OUT)/%_fault1.m: %.m | $(OUT)
	sed 's/^  FAULT: 0;/  FAULT: 1;/' $< > $@
	grep -q '^  FAULT: 1;' $@

$(OUT)/%_fault2.m: %.m | $(OUT)
	sed 's/^  FAULT: 0;/  FAULT: 2;/' $< > $@
	grep -q '^  FAULT: 2;' $@

$(OUT)/%.c: $(OUT)/%.m
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --colour off $< --output $@

$(OUT)/%.bin: $(OUT)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A model passes only when the verifier exits 0 and says so.
$(OUT)/%.pass: $(OUT)/%.bin
	@echo "model $*"
	@start=$$(date +%s); \
	timeout $(TIMEOUT) $< > $(OUT)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -E '^\s+[0-9]+ states' $(OUT)/$*.log | tail -1; \
	echo "  $$((end - start)) s, exit $$rc"; \
	if [ $$rc -eq 124 ]; then echo "  FAIL: time-out after $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(OUT)/$*.log; then \
	  grep -m1 -E 'Assertion failed|Invariant|invariant|deadlock|liveness' $(OUT)/$*.log; \
	  echo "  FAIL: see $(OUT)/$*.log"; exit 1; fi; \
	touch $@

# A seeded fault must end in a reported error, not a pass or a time-out.
$(OUT)/%.caught: $(OUT)/%.bin
	@echo "fault $*"
	@timeout $(TIMEOUT) $< > $(OUT)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "  FAIL: time-out after $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -eq 0 ] || ! grep -q 'error(s) found' $(OUT)/$*.log; then \
	  echo "  FAIL: seeded fault not caught"; exit 1; fi; \
	grep -m1 -E 'Assertion failed|Invariant|invariant|deadlock|liveness' $(OUT)/$*.log | sed 's/^[[:space:]]*/  /'; \
	touch $@

$(OUT):
	mkdir -p $@

clean:
	rm -f $(addprefix $(OUT)/,*.m *.c *.bin *.log *.pass *.caught)

.SECONDARY:
.DELETE_ON_ERROR:
