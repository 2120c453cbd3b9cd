SHELL := /bin/bash
.SUFFIXES:

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/kl_lpm.f
RTL := $(shell cat $(RTL_F))

# BUILD_B values checked by lint and elab: 0 is build A, 1 adds the host-route table
BUILDS ?= 0 1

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
	@set -e; for b in $(BUILDS); do \
	  echo "lint: BUILD_B=$$b"; \
	  $(VERILATOR) --lint-only -Wall --top-module kl_lpm -GBUILD_B=$$b syn/lint_waivers.vlt \
	    -f $(RTL_F); \
	  $(SLANG) --top kl_lpm -G BUILD_B=$$b $(SLANG_WARNINGS) -f $(RTL_F) -q; \
	done

# ---------------------------------------------------------------- elab
ELAB_MACROS := $(wildcard syn/macros/*.sv)

elab:
	mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  $(YOSYS) -q -l $(BUILD)/elab/yosys_$$b.log \
	    -p "read_slang -DSYNTHESIS --top kl_lpm -G BUILD_B=$$b -f $(RTL_F) $(ELAB_MACROS); \
	    script syn/elab.ys"; \
	  echo "elab BUILD_B=$$b: no latch, loop, undriven or multiply driven net"; \
	done

# ---------------------------------------------------------------- tests
include mk/tests.mk

# ---------------------------------------------------------------- model
-include mk/model.mk
include mk/bits.mk
include mk/capacity.mk
include mk/syn.mk

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- mutants
# deliberate one-line faults, each applied to a copy of the repository
.PHONY: mutants
mutants: $(BUILD)/test/top.list
	@mkdir -p $(BUILD)/test
	@cat dv/tests/unit.list $(BUILD)/test/top.list >$(BUILD)/test/all.list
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
