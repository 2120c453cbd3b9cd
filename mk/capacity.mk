CAPACITY_DIR := $(BUILD)/capacity
CAPACITY_SEED ?= 1
# rtl reads the kl_lpm defaults, proposed the sizes listed in the script
CAPACITY_SIZES ?= rtl

# a route set that does not fit fails the target
.PHONY: capacity
capacity:
	@mkdir -p $(CAPACITY_DIR)
	$(PYTHON) dv/perf/capacity/capacity.py --seed $(CAPACITY_SEED) --rtl rtl/kl_lpm.sv \
	  --sizes $(CAPACITY_SIZES) --out $(CAPACITY_DIR)/capacity.txt
