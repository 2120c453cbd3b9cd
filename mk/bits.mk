BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3

BITS_DIR := $(BUILD)/bits
BITS_SOURCE := dv/perf/bits_per_route
BITS_LIST := $(BITS_SOURCE)/kl_bits_tb.f
BITS_BIN := $(BITS_DIR)/obj/Vkl_bits_tb
BITS_JOBS ?= 2

# three paper-shaped tables and one with random placement, with BITS_TABLE_ARGS passed to the
# generator of the paper-shaped ones (for example --sixteens 2000 or --skew 3)
BITS_SEEDS ?= 1 2 3
BITS_RANDOM_SEED ?= 4
BITS_TABLE_ARGS ?=

BITS_FLAGS := --binary --timing --assert -Wno-lint -Wno-style -Wno-fatal -Werror-USERERROR \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1 -j $(BITS_JOBS)

$(BITS_BIN): $(shell cat $(BITS_LIST)) $(BITS_LIST)
	@mkdir -p $(@D)
	$(VERILATOR) $(BITS_FLAGS) --top-module kl_bits_tb --Mdir $(@D) -o $(@F) -f $(BITS_LIST) \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# a missed target is reported and does not fail the target. A table that cannot be generated or a
# run that stops does.
.PHONY: bits
bits: $(BITS_BIN)
	@set -euo pipefail; \
	start=$$(date +%s); \
	manifest=$(BITS_DIR)/tables.txt; \
	: >$$manifest; \
	for seed in $(BITS_SEEDS); do \
	  table=$(BITS_DIR)/clustered_$$seed.txt; \
	  $(PYTHON) $(BITS_SOURCE)/generate_table.py --seed $$seed --placement clustered \
	    $(BITS_TABLE_ARGS) --out $$table; \
	  echo "clustered_$$seed paper $$table" >>$$manifest; \
	done; \
	table=$(BITS_DIR)/random_$(BITS_RANDOM_SEED).txt; \
	$(PYTHON) $(BITS_SOURCE)/generate_table.py --seed $(BITS_RANDOM_SEED) --placement random \
	  --out $$table; \
	echo "random_$(BITS_RANDOM_SEED) random $$table" >>$$manifest; \
	$(BITS_BIN) +manifest=$$manifest +verilator+seed+1 +verilator+rand+reset+2 \
	  | tee $(BITS_DIR)/bits.log; \
	grep -q '^bits per route: ' $(BITS_DIR)/bits.log; \
	grep -Eq '^[0-9]+ passed, [0-9]+ failed$$' $(BITS_DIR)/bits.log; \
	echo "bits: tables and measurement took $$(( $$(date +%s) - start )) s"
