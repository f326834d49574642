# Murphi models of the ring and reference ordering rules and of the ring reader pipeline, checked with Rumur

SHELL := /bin/bash
ROOT := $(abspath ..)
OUT := $(ROOT)/build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS := -O2 -mcx16
THREADS ?= 4
TIMEOUT ?= 300

MODELS := stg_ring tnr_ref stg_pipe

# Deliberate test faults, each applied by one sed to a copy of its model, and the report that
# the copy must fail with (any error where none is given).
FAULTS := stg_ring_fault1 stg_ring_fault2 tnr_ref_fault1 tnr_ref_fault2 tnr_ref_fault3 stg_pipe_cut \
          stg_pipe_wrap stg_pipe_norel stg_pipe_ahead
EXPECT_stg_pipe_cut := slot freed with a read in flight
EXPECT_stg_pipe_wrap := deadlock
EXPECT_stg_pipe_norel := deadlock
EXPECT_stg_pipe_ahead := reader ahead only while the join holds

# The pipeline model checks progress by its drain rule, which ends in a state that only
# repeats itself when the drain stops short, so it needs stuttering detection.
DEADLOCK = $(if $(filter stg_pipe%,$*),stuttering,stuck)

.PHONY: all check faults clean

all: check faults

check: $(addprefix $(OUT)/,$(addsuffix .pass,$(MODELS)))

faults: $(addprefix $(OUT)/,$(addsuffix .caught,$(FAULTS)))

$(OUT)/%.c: %.m | $(OUT)
	$(RUMUR) --deadlock-detection $(DEADLOCK) --threads $(THREADS) --colour off $< --output $@

# a cut frame frees its half-read slot at once
$(OUT)/stg_ring_fault1.m: stg_ring.m | $(OUT)
	sed 's/^      slot\[s\]\.rel := true;$$/      slot[s].state := S_FREED;/' $< > $@
	! cmp -s $< $@

# the reader starts a closed line before its write responses
$(OUT)/stg_ring_fault2.m: stg_ring.m | $(OUT)
	sed 's/^       slot\[s\]\.wr_resp = slot\[s\]\.wr_issued then$$/       true then/' $< > $@
	! cmp -s $< $@

# no read gating
$(OUT)/tnr_ref_fault1.m: tnr_ref.m | $(OUT)
	sed 's/^  cnt\[rbuf()\] > ref_row(rd_i)$$/  true/' $< > $@
	! cmp -s $< $@

# a frame after a bad frame does not bypass
$(OUT)/tnr_ref_fault2.m: tnr_ref.m | $(OUT)
	sed 's/^    (byp | !prev_bad) &$$/    true \&/' $< > $@
	! cmp -s $< $@

# reads ahead without gating
$(OUT)/tnr_ref_fault3.m: tnr_ref.m | $(OUT)
	sed 's/^  cnt\[wbuf\] > clamp_row(ah_i, ah_dy)$$/  true/' $< > $@
	! cmp -s $< $@

# a line cut while half read frees its slot at the cut
$(OUT)/stg_pipe_cut.m: stg_pipe.m | $(OUT)
	sed 's/^    cut_partial := burst_q != 0 & tag_count > 0;$$/    cut_partial := false;/' $< > $@
	! cmp -s $< $@

# the read waits for a write-response pointer less than half the sequence ahead
$(OUT)/stg_pipe_wrap.m: stg_pipe.m | $(OUT)
	sed 's/^      look_done := sdist(sdist(done_q, look_seq), 1) < SLOTS;$$/      look_done := sdist(done_q, look_seq) != 0 \& sdist(done_q, look_seq) < SLOTS;/' $< > $@
	! cmp -s $< $@

# a long frame released without a partner frees none of its slots
$(OUT)/stg_pipe_norel.m: stg_pipe.m | $(OUT)
	sed 's/^\( *\)lat_rel := lng\[latest\]\.lines > 0;$$/\1lat_rel := false;/' $< > $@
	! cmp -s $< $@

# the reader moves on to the next frame before the join has started its own
$(OUT)/stg_pipe_ahead.m: stg_pipe.m | $(OUT)
	sed 's/^      if !ahead \& j_frame then$$/      if !ahead then/' $< > $@
	! cmp -s $< $@

$(OUT)/%.c: $(OUT)/%.m
	$(RUMUR) --deadlock-detection $(DEADLOCK) --threads $(THREADS) --colour off $< --output $@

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

# A test fault must end in a reported error, not a pass or a time-out.
$(OUT)/%.caught: $(OUT)/%.bin
	@echo "fault $*"
	@timeout $(TIMEOUT) $< > $(OUT)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "  FAIL: time-out after $(TIMEOUT) s"; exit 1; fi; \
	if [ $$rc -eq 0 ] || ! grep -q 'error(s) found' $(OUT)/$*.log; then \
	  echo "  FAIL: test fault not caught"; exit 1; fi; \
	if [ -n "$(EXPECT_$*)" ] && ! grep -q "$(EXPECT_$*)" $(OUT)/$*.log; then \
	  echo "  FAIL: caught, but not as $(EXPECT_$*)"; exit 1; fi; \
	grep -m1 -E 'Assertion failed|Invariant|invariant|deadlock|liveness' $(OUT)/$*.log | sed 's/^[[:space:]]*/  /'; \
	touch $@

$(OUT):
	mkdir -p $@

clean:
	rm -f $(addprefix $(OUT)/,*.m *.c *.bin *.log *.pass *.caught)

.SECONDARY:
.DELETE_ON_ERROR:
