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
include mk/gate.mk
include mk/pnr.mk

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
# node allocator at a small size: conservation, no unit allocated twice and no reuse before its
# grace period, proved by bounded model checking to the depth set in the sby file (k-induction is
# open); the cover task shows the assumptions leave the interesting cases reachable
FORMAL_TASKS := bmc cover
FORMAL_DEPTH = $(shell sed -n 's/^bmc: depth //p' dv/formal/node_alloc/kl_node_alloc.sby)
.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@for task in $(FORMAL_TASKS); do \
	  sby -f -d $(BUILD)/formal/node_alloc_$$task dv/formal/node_alloc/kl_node_alloc.sby $$task \
	    >$(BUILD)/formal/node_alloc_$$task.log 2>&1 & \
	done; wait
	@status=0; for task in $(FORMAL_TASKS); do \
	  log=$(BUILD)/formal/node_alloc_$$task.log; \
	  time=$$(sed -n 's/.*Elapsed clock time .*(\([0-9]*\))$$/\1 s/p' $$log | tail -n 1); \
	  if [ $$task = bmc ]; then what="bounded proof to depth $(FORMAL_DEPTH), k-induction open"; \
	  else what="cover"; fi; \
	  if grep -q "DONE (PASS" $$log; then \
	    echo "formal node_alloc $$task: pass ($$what, $$time)"; \
	  else \
	    echo "formal node_alloc $$task: FAILED ($$what), see $$log"; status=1; \
	  fi; \
	done; exit $$status
