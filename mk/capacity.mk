CAPACITY_DIR := $(BUILD)/capacity
CAPACITY_SEED ?= 1

# any miss of the clustered or blocks placement fails the target, and so does a memory miss of the
# random placement; its compact roots past the run limit are listed and counted as a known miss
.PHONY: capacity
capacity:
	@mkdir -p $(CAPACITY_DIR)
	$(PYTHON) dv/perf/capacity/capacity.py --seed $(CAPACITY_SEED) --rtl rtl/kl_lpm.sv \
	  --out $(CAPACITY_DIR)/capacity.txt
