PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_JOBS ?= 2
# each flow step of a layout is stopped after PNR_TIMEOUT seconds, and a stopped step fails it
PNR_TIMEOUT ?= 14400
PNR_CELL_LIMIT := 40000
# the flow runs its steps one at a time, so it does not take the jobs of make pnr
PNR_FLOW = env MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_DIR)/results/asap7/kl_lpm/pnr_$(1)
PNR_REPORTS = $(PNR_DIR)/reports/asap7/kl_lpm/pnr_$(1)

include syn/layouts.mk
KL_PNR_UTILIZATION := $(shell sed -n 's/^KL_PNR_UTILIZATION = //p' syn/config.mk)
KL_PNR_MARGIN := $(shell sed -n 's/^KL_PNR_MARGIN = //p' syn/config.mk)

# port budgets of the constraints in ns, for the views of a black-boxed part
PNR_INPUT_MIN := $(shell awk '$$1 == "set" && $$2 == "input_min" { print $$3 / 1000 }' \
  syn/constraint.sdc)

# $(1) is the layout, $(2) the flow step, $(3) the log
define pnr_step
	@timeout -k 60 $(PNR_TIMEOUT) $(PNR_FLOW) FLOW_VARIANT=pnr_$(1) $(2) >$(3) 2>&1; status=$$?; \
	case $$status in \
	  0) ;; \
	  124|137) echo "pnr-$(1): FAILED, $(2) stopped at the limit of $(PNR_TIMEOUT) s" \
	    | tee $(PNR_DIR)/status-$(1).txt; exit 1 ;; \
	  *) tail -n 30 $(3); echo "pnr-$(1): FAILED, $(2) ended with status $$status, see $(3)" \
	    | tee $(PNR_DIR)/status-$(1).txt; exit 1 ;; \
	esac
endef

# A layout: views of its black-boxed parts, flow synthesis, the cell limit, the layout to the final
# report, and the checks of the routed design. Earlier results of the layout are removed first,
# because the flow does not redo a step when only the parameters change.
pnr_parts = $(sort $(foreach box,$(KL_PNR_BOXES_$(1)),$(lastword $(subst =, ,$(box)))))

.SECONDEXPANSION:
pnr-%: $(PNR_DIR)/check.tcl $$(foreach part,$$(call pnr_parts,$$*),$(PNR_DIR)/black_box/kl_part_$$(part).lib)
	@test -n "$(KL_PNR_$*)" || { echo "pnr-$*: no such layout"; exit 1; }
	@rm -f $(PNR_DIR)/status-$*.txt $(PNR_DIR)/check-pnr_$*.rpt $(PNR_DIR)/floorplan-pnr_$*.mk
	@$(PNR_FLOW) FLOW_VARIANT=pnr_$* clean_all >/dev/null 2>&1
	@mkdir -p $(PNR_DIR)/run
	@date +%s >$(PNR_DIR)/run/$*.start
	$(call pnr_step,$*,synth,$(PNR_DIR)/run/$*.synth.log)
	@python3 scripts/pnr_report_check.py cells $(call PNR_REPORTS,$*)/synth_stat.txt $* \
	  $(PNR_CELL_LIMIT) || { echo "pnr-$*: FAILED, over $(PNR_CELL_LIMIT) standard cells" \
	  >$(PNR_DIR)/status-$*.txt; exit 1; }
	@python3 scripts/pnr_floorplan.py $(call PNR_REPORTS,$*)/synth_stat.txt \
	  $(KL_PNR_UTILIZATION) $(KL_PNR_MARGIN) $(PNR_DIR)/floorplan-pnr_$*.mk >/dev/null
	$(call pnr_step,$*,finish,$(PNR_DIR)/run/$*.layout.log)
	$(call pnr_step,$*,run RUN_SCRIPT=$(abspath $(PNR_DIR))/check.tcl RUN_LOG_NAME_STEM=check,$(PNR_DIR)/run/$*.check.log)
	@line=$$(python3 scripts/pnr_report_check.py layout $(PNR_DIR)/check-pnr_$*.rpt $* \
	  $(call PNR_REPORTS,$*)/5_route_drc.rpt); status=$$?; \
	  line="$$line, $$(( $$(date +%s) - $$(cat $(PNR_DIR)/run/$*.start) )) s in all"; \
	  echo "$$line" | tee $(PNR_DIR)/status-$*.txt; exit $$status

# Views of a part that another layout keeps as a black box, from the part's ports at its
# parameters. Its pins take the budgets of the constraints.
$(PNR_DIR)/black_box/kl_part_%.lib: syn/layouts.mk scripts/syn_black_box.py syn/constraint.sdc $(RTL)
	@mkdir -p $(@D)
	spec="$(KL_PNR_$*)"; set -- $$spec; module=$$1; shift; params=""; \
	while [ $$# -gt 1 ]; do params="$$params -G $$1=$$2"; shift 2; done; \
	$(YOSYS) -q -l $(@D)/kl_part_$*.log -p "read_slang -DSYNTHESIS --ignore-assertions \
	  --top $$module $$params -f $(RTL_F) $(ELAB_MACROS); hierarchy -top $$module; \
	  write_json $(@D)/kl_part_$*.json" && \
	python3 scripts/syn_black_box.py $(@D)/kl_part_$*.json $$module $(SYN_PORT_BUDGET) \
	  $(@D)/kl_part_$*.lef $@ --hold-ns $(PNR_INPUT_MIN) --name kl_part_$*

# the checks of a routed layout, run by the flow on its final database
$(PNR_DIR)/check.tcl: syn/pnr_check.tcl | $(PNR_DIR)
	cp $< $@

$(PNR_DIR):
	mkdir -p $@

# Every instance of kl_lpm in both builds of the 1K-line build must be laid out, whole or by its
# parts, with the same parameters.
.PHONY: pnr-check-units
pnr-check-units: | $(PNR_DIR)
	SLANG=$(SLANG) python3 scripts/pnr_unit_check.py syn/layouts.mk $(RTL_F) $(PNR_DIR)/unit_check \
	  $(PNR_LAYOUTS)

# Every layout runs even when another fails, PNR_JOBS at a time, then the gate-level checks. A
# failed layout or check is listed and fails the target.
.PHONY: pnr pnr-layouts
pnr: pnr-check-units
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) pnr-layouts; \
	$(MAKE) --no-print-directory pnr-gate; gate=$$?; \
	failed=""; \
	for layout in $(PNR_LAYOUTS); do \
	  status=$(PNR_DIR)/status-$$layout.txt; \
	  if [ -f $$status ]; then line=$$(head -n 1 $$status); else line="pnr-$$layout: FAILED, no result"; fi; \
	  echo "$$line"; \
	  case "$$line" in *FAILED*) failed="$$failed $$layout" ;; esac; \
	done; \
	if [ $$gate -ne 0 ]; then failed="$$failed gate-level"; fi; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: every layout and the gate-level checks passed"

pnr-layouts: $(addprefix pnr-,$(PNR_LAYOUTS))

# the gate-level checks of the synthesized netlist
.PHONY: pnr-gate
pnr-gate: pnr-gate-reset pnr-gate-test
