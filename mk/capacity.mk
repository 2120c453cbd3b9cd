CAPACITY_DIR := $(BUILD)/capacity
CAPACITY_SEED ?= 1

# a miss is reported and does not fail the target; a table that cannot be built does
.PHONY: capacity
capacity:
	@mkdir -p $(CAPACITY_DIR)
	$(PYTHON) dv/perf/capacity/capacity.py --seed $(CAPACITY_SEED) --rtl rtl/kl_lpm.sv \
	  --out $(CAPACITY_DIR)/capacity.txt
