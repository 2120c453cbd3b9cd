SHELL := /bin/bash
.SUFFIXES:

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/kl_lpm.f
RTL := $(shell cat $(RTL_F))

# size casts stay because they keep widths right when the memory size parameters change
SLANG_WARNINGS := -Wextra -Wno-useless-cast -Werror

# simulation builds: assertions on, random initial state, lint left to the lint target; an
# elaboration-time $error still stops the build
SIM_FLAGS := --binary --timing --assert -Wno-lint -Wno-style -Wno-fatal -Werror-USERERROR \
  --x-assign unique --x-initial unique -O2 --output-split 20000 \
  -CFLAGS -O1 -j $(JOBS)

.PHONY: all lint test elab model synth clean

all: lint test elab

# ---------------------------------------------------------------- lint
lint:
	$(VERILATOR) --lint-only -Wall --top-module kl_lpm syn/lint_waivers.vlt -f $(RTL_F)
	$(SLANG) --top kl_lpm $(SLANG_WARNINGS) -f $(RTL_F) -q

# ---------------------------------------------------------------- elab
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# ---------------------------------------------------------------- tests
include mk/tests.mk

# ---------------------------------------------------------------- model
-include mk/model.mk
include mk/bits.mk
include mk/syn.mk

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- mutants
# deliberate one-line faults, each applied to a copy of the repository
.PHONY: mutants
mutants: $(BUILD)/test/top.list
	@mkdir -p $(BUILD)/test
	@cat $(TEST_LISTS) >$(BUILD)/test/all.list
	python3 scripts/mutants.py run --parallel $(JOBS) --jobs 1

# ---------------------------------------------------------------- formal
# node allocator: conservation, no unit allocated twice, no reuse before its grace period
# (k-induction, so the proof is unbounded); the cover task shows the assumptions leave the
# interesting cases reachable
FORMAL_TASKS := prove cover
.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@status=0; for task in $(FORMAL_TASKS); do \
	  sby -f -d $(BUILD)/formal/node_alloc_$$task dv/formal/node_alloc/kl_node_alloc.sby $$task \
	    >$(BUILD)/formal/node_alloc_$$task.log 2>&1; \
	  if grep -q "DONE (PASS" $(BUILD)/formal/node_alloc_$$task.log; then \
	    echo "formal node_alloc $$task: pass"; \
	  else \
	    echo "formal node_alloc $$task: FAILED, see $(BUILD)/formal/node_alloc_$$task.log"; status=1; \
	  fi; \
	done; exit $$status
