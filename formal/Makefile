# Formal proofs with SymbiYosys and the same properties as SVA in Verilator

SHELL := /bin/bash
export TMPDIR := /tmp

ROOT := ..
BUILD := $(ROOT)/build/formal
JOBS ?= $(shell nproc)
SEEDS ?= 1 2 3

# sby file and task of every proof
PROOFS := fifo:depth4 fifo:depth3 fifo:cover \
          csr_ctx:prove csr_ctx:cover \
          mem:safety mem:progress mem:cover mem:readycover \
          stg_queue:prove stg_queue:cover
SIMS := fifo csr_ctx mem stg_queue

SIM_SRC_fifo := inu_pkg.sv inu_fifo.sv
SIM_SRC_csr_ctx := inu_pkg.sv inu_csr_ctx.sv
SIM_SRC_mem := inu_pkg.sv inu_fifo.sv inu_mem.sv
SIM_SRC_stg_queue := inu_pkg.sv inu_stg_queue.sv
RTL_PATH := $(ROOT)/rtl/common $(ROOT)/rtl/mem $(ROOT)/rtl/csr $(ROOT)/rtl/stg
vpath %.sv $(RTL_PATH)

PROOF_RESULTS := $(foreach p,$(PROOFS),$(BUILD)/$(subst :,_,$(p)).result)
SIM_RESULTS := $(foreach s,$(SIMS),$(foreach n,$(SEEDS),$(BUILD)/sim_$(s)_$(n).result))

.PHONY: all proofs sims clean
.NOTPARALLEL: all

all:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/*.result
	@$(MAKE) --no-print-directory -k -j$(JOBS) proofs sims || true
	@pass=0; fail=0; \
	for p in $(PROOF_RESULTS) $(SIM_RESULTS); do \
	  name=$$(basename $$p .result); \
	  if [ -f $$p ] && [ "$$(head -n 1 $$p)" = PASS ]; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	    echo "FAIL $$name: $$(cat $$p 2>/dev/null || echo no result)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail = 0 ]

proofs: $(PROOF_RESULTS)

sims: $(SIM_RESULTS)

# A task passes only when sby leaves its PASS marker. UNKNOWN, FAIL, ERROR
# and TIMEOUT all count as failures.
$(PROOF_RESULTS): $(BUILD)/%.result: *.sby *.sv $(wildcard $(ROOT)/rtl/*/*.sv)
	@stem=$*; sby_file=$${stem%_*}; task=$${stem##*_}; \
	rm -rf $(BUILD)/$*; start=$$(date +%s); \
	sby -d $(BUILD)/$* $$sby_file.sby $$task > $(BUILD)/$*.log 2>&1; rc=$$?; \
	took=$$(( $$(date +%s) - start )); \
	if [ $$rc = 0 ] && [ -f $(BUILD)/$*/PASS ]; then \
	  echo PASS > $@; echo "$* PASS in $${took} s"; \
	else \
	  status=$$(ls $(BUILD)/$*/ 2>/dev/null | grep -E '^(FAIL|UNKNOWN|ERROR|TIMEOUT)$$' || echo ERROR); \
	  echo "$$status after $${took} s, see $(BUILD)/$*.log" > $@; echo "$* $$status"; \
	fi

$(BUILD)/sim/%/sim: inu_fv_%.sv tb_fv_%.sv $(wildcard $(ROOT)/rtl/*/*.sv)
	@mkdir -p $(BUILD)/sim/$*
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  $(addprefix -I,$(RTL_PATH)) $(foreach f,$(SIM_SRC_$*),$(firstword $(wildcard $(addsuffix /$(f),$(RTL_PATH))))) \
	  inu_fv_$*.sv tb_fv_$*.sv --top-module tb_fv_$* -Mdir $(BUILD)/sim/$* -o sim \
	  > $(BUILD)/sim/$*.build.log 2>&1 || (tail -n 20 $(BUILD)/sim/$*.build.log; exit 1)

# One simulation per harness and seed
define sim_rule
$$(BUILD)/sim_$(1)_%.result: $$(BUILD)/sim/$(1)/sim
	@if $$(BUILD)/sim/$(1)/sim +verilator+seed+$$* +verilator+rand+reset+2 > $$(BUILD)/sim_$(1)_$$*.log 2>&1 \
	   && grep -q "checked" $$(BUILD)/sim_$(1)_$$*.log && ! grep -q "%Error" $$(BUILD)/sim_$(1)_$$*.log; then \
	  echo PASS > $$@; echo "sim $(1) seed $$* PASS"; \
	else \
	  echo "sim failed, see $$(BUILD)/sim_$(1)_$$*.log" > $$@; echo "sim $(1) seed $$* FAIL"; \
	fi
endef
$(foreach s,$(SIMS),$(eval $(call sim_rule,$(s))))

clean:
	rm -rf $(BUILD)
