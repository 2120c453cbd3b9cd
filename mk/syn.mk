FLOW_HOME ?= $(error FLOW_HOME must name the OpenROAD flow scripts' flow directory)
BUILD ?= build
SYN_DIR := $(BUILD)/syn
SYN_CORES ?= 2
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_DIR)) NUM_CORES=$(SYN_CORES)

# report sections that a timing run must write
# The synthesized netlist has no fanout buffers, so its timing is reported again after
# pre-placement buffering. The buffers stay in memory and the netlist is not changed.
SYN_UNIT_SECTIONS := cells macros netlist_worst_setup_slack netlist_worst_path \
  buffered_worst_setup_slack buffered_tns top_paths data_worst_setup_slack data_tns data_top_paths \
  input_worst_path output_worst_path end
SYN_SECTIONS := $(SYN_UNIT_SECTIONS) path_groups group_worst_paths root_combine ecmp_member_select

define SYN_TIMING_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $$::env(WORK_HOME)/timing-$$::env(FLOW_VARIANT).rpt
file delete -force $$report

proc section {name} {
  upvar report report
  set channel [open $$report a]
  puts $$channel "\n== $$name"
  close $$channel
}

proc line {text} {
  upvar report report
  set channel [open $$report a]
  puts $$channel $$text
  close $$channel
}

proc paths_from {patterns} {
  set cells {}
  foreach pattern $$patterns {
    set matched [get_cells -quiet $$pattern]
    if {[llength $$matched] == 0} {
      error "no cells match $$pattern"
    }
    lappend cells {*}$$matched
  }
  return $$cells
}

# cells and macros
set cells 0
array set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$$inst getMaster]
  if {[$$master isBlock]} {
    incr macros([$$master getName])
  } else {
    incr cells
  }
}
section cells
line "standard cells $$cells"
section macros
foreach name [lsort [array names macros]] {
  line "$$name $$macros($$name)"
}

# as synthesized
section netlist_worst_setup_slack
report_worst_slack -max -digits 1 >> $$report
section netlist_worst_path
report_checks -path_delay max -format full -fields {fanout cap} -digits 1 >> $$report

# buffered
set_dont_use $$::env(DONT_USE_CELLS)
repair_design -pre_placement

section buffered_worst_setup_slack
report_worst_slack -max -digits 1 >> $$report
section buffered_tns
report_tns -max -digits 1 >> $$report
section top_paths
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -sort_by_slack \
  -format full -fields {fanout} -digits 1 >> $$report

# Data paths only: the reset input reaches every register through an unbuffered tree until
# placement, so its paths are left to the layout run.
set_false_path -from [get_ports i_rst_n]
section data_worst_setup_slack
report_worst_slack -max -digits 1 >> $$report
section data_tns
report_tns -max -digits 1 >> $$report
section data_top_paths
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -sort_by_slack \
  -format full -fields {fanout} -digits 1 >> $$report

# The units pass tokens and addresses to each other without a register, so a path between two
# units is timed in halves against the input and output budgets of the constraints. Its slack is
# the sum of the two halves' slacks less the two budgets.
section input_worst_path
report_checks -path_delay max -from [all_inputs -no_clocks] -group_path_count 10 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -format full -fields {fanout} -digits 1 >> $$report
section output_worst_path
report_checks -path_delay max -to [all_outputs] -group_path_count 10 -endpoint_path_count 1 \
  -format full -fields {fanout} -digits 1 >> $$report

# the rest names the units of kl_lpm
if {$$::env(DESIGN_NAME) eq "kl_lpm"} {

# path groups by capturing unit
group_path -name input -from [all_inputs -no_clocks]
group_path -name output -to [all_outputs]
foreach {name pattern} {
  front_end u_front_end.*
  completion_buffer u_completion_buffer.*
  epoch_tracker u_epoch_tracker.*
  root_stage u_root_stage.*
  walk_stage g_walk*
  result_stage u_result_stage.*
  csr u_csr.*
} {
  set cells [get_cells -quiet $$pattern]
  if {[llength $$cells] > 0} {
    group_path -name $$name -to $$cells
  }
}

section path_groups
report_checks -path_delay max -format slack_only -digits 1 >> $$report
section group_worst_paths
report_checks -path_delay max -group_path_count 1 -format full -fields {fanout} -digits 1 >> $$report

section root_combine
report_checks -path_delay max \
  -from [paths_from {u_root_stage.u_root_run_ram.line_r* u_root_stage.*_6_r*}] \
  -format full -fields {fanout} -digits 1 >> $$report
section ecmp_member_select
report_checks -path_delay max \
  -from [paths_from {u_result_stage.u_ecmp_*_ram.line_r* u_result_stage.select_*_r*}] \
  -format full -fields {fanout} -digits 1 >> $$report

}

section end
endef

$(SYN_DIR)/timing.tcl: mk/syn.mk | $(SYN_DIR)
	$(file >$@,$(SYN_TIMING_TCL))

$(SYN_DIR):
	mkdir -p $@

# Each flow step is stopped after SYN_TIMEOUT seconds, and a stopped step fails the run. The
# variant's synthesis results are removed first, because the flow does not redo synthesis when only
# the unit's parameters change.
SYN_TIMEOUT ?= 7200

# $(1) is the variant, $(2) the report sections it must write
define syn_run
	rm -f $(SYN_DIR)/timing-$(1).rpt
	$(SYN_FLOW) FLOW_VARIANT=$(1) clean_synth
	@start=$$(date +%s); \
	timeout -k 60 $(SYN_TIMEOUT) $(SYN_FLOW) FLOW_VARIANT=$(1) synth; status=$$?; \
	case $$status in \
	  0) echo "synth-$(1): flow synthesis took $$(( $$(date +%s) - start )) s" ;; \
	  124|137) echo "synth-$(1): FAILED, flow synthesis stopped at the limit of $(SYN_TIMEOUT) s"; exit 1 ;; \
	  *) echo "synth-$(1): FAILED, flow synthesis ended with status $$status"; exit 1 ;; \
	esac
	@timeout -k 60 $(SYN_TIMEOUT) $(SYN_FLOW) FLOW_VARIANT=$(1) CORNERS=WC run \
	  RUN_SCRIPT=$(abspath $(SYN_DIR))/timing.tcl RUN_LOG_NAME_STEM=timing; status=$$?; \
	case $$status in \
	  0) ;; \
	  124|137) echo "synth-$(1): FAILED, timing stopped at the limit of $(SYN_TIMEOUT) s"; exit 1 ;; \
	  *) echo "synth-$(1): FAILED, timing ended with status $$status"; exit 1 ;; \
	esac
	@python3 scripts/syn_report_check.py $(SYN_DIR)/timing-$(1).rpt synth-$(1) $(2)
endef

.PHONY: synth synth-flat synth-small synth-units synth-breakdown
synth: synth-units

# the whole full-size design in one run, which does not finish in gate mapping on a shared machine
synth-flat: $(SYN_DIR)/timing.tcl
	$(call syn_run,full,$(SYN_SECTIONS))

synth-small: $(SYN_DIR)/timing.tcl
	$(call syn_run,small,$(SYN_SECTIONS))

# the full-size design one unit at a time, from the same configuration and constraints
SYN_UNITS := root_stage walk1 result_stage walk2 walk3 front_end completion_buffer epoch_tracker csr \
  walk5 walk4 walk6 walk7 walk8 cmd_dispatch result_writer slot_port_mux alloc_mux record_agent \
  root_publisher slot_scheduler scrubber change_engine node_alloc \
  host_generation host_table csr_b cmd_dispatch_b

# The change engine runs whole. Its parts keep targets of their own: one context, and the engine
# with its contexts as black boxes.
define syn_unit_target
.PHONY: synth-unit-$(1)
synth-unit-$(1): $(SYN_DIR)/timing.tcl
	$$(call syn_run,unit_$(1),$(SYN_UNIT_SECTIONS))
endef
$(foreach unit,$(SYN_UNITS) change_context change_engine_rest,$(eval $(call syn_unit_target,$(unit))))

# The engine without its contexts reads each context as a macro whose ports take the unit port
# budgets (a quarter of the clock period in the constraints, in ns), from views written from the
# context's own ports.
SYN_BLACK_BOX := $(SYN_DIR)/black_box
SYN_PORT_BUDGET := $(shell awk '$$1 == "set" && $$2 == "clk_period" { print $$3 / 4000 }' \
  syn/constraint.sdc)
synth-unit-change_engine_rest: $(SYN_BLACK_BOX)/kl_change_context.lib

$(SYN_BLACK_BOX)/kl_change_context.lib: syn/black_box_change_context.ys scripts/syn_black_box.py \
  syn/constraint.sdc $(shell sed -e 's://.*::' rtl/kl_lpm.f) | $(SYN_DIR)
	mkdir -p $(SYN_BLACK_BOX)
	$(YOSYS) -q -l $(SYN_BLACK_BOX)/kl_change_context.log \
	  -p 'script syn/black_box_change_context.ys; write_json $(SYN_BLACK_BOX)/kl_change_context.json'
	python3 scripts/syn_black_box.py $(SYN_BLACK_BOX)/kl_change_context.json kl_change_context \
	  $(SYN_PORT_BUDGET) $(SYN_BLACK_BOX)/kl_change_context.lef $@

# Every instance of kl_lpm in both builds must be one of the unit runs, with the same parameters.
.PHONY: synth-check-units
synth-check-units: | $(SYN_DIR)
	SLANG=$(SLANG) python3 scripts/syn_unit_check.py syn/config.mk $(RTL_F) $(SYN_DIR)/unit_check \
	  $(SYN_UNITS)

# Every unit runs even when an earlier one fails. A failed unit is listed and fails the target.
synth-units: synth-check-units
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(SYN_UNITS); do \
	  report=$(SYN_DIR)/timing-unit_$$unit.rpt; \
	  case " $$failed " in \
	    *" $$unit "*) printf '%-18s FAILED, see the log above\n' $$unit; continue ;; \
	  esac; \
	  test -f $$report || { printf '%-18s FAILED, %s missing\n' $$unit $$report; \
	    failed="$$failed $$unit"; continue; }; \
	  printf '%-18s %s cells, %s macros, data slack %s, input %s, output %s\n' $$unit \
	    "$$(awk '/^== cells/ { getline; print $$3 }' $$report)" \
	    "$$(awk '/^== macros/ { on = 1; next } /^== / { on = 0 } on { n += $$2 } END { print n + 0 }' $$report)" \
	    "$$(awk '/^== data_worst_setup_slack/ { getline; print $$NF }' $$report)" \
	    "$$(awk '/^== input_worst_path/ { on = 1 } on && /slack \(/ { print $$1; exit }' $$report)" \
	    "$$(awk '/^== output_worst_path/ { on = 1 } on && /slack \(/ { print $$1; exit }' $$report)"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth-units: FAILED:$$failed"; exit 1; fi; \
	echo "synth-units: every unit passed"

# where the gates of the 1K-line build are, before mapping (Yosys generic gates, hierarchy kept)
synth-breakdown: | $(SYN_DIR)
	$(YOSYS) -q -l $(SYN_DIR)/breakdown.log -p 'script syn/breakdown.ys; tee -q -o $(SYN_DIR)/breakdown.txt stat'
	python3 scripts/syn_breakdown.py $(SYN_DIR)/breakdown.txt

# the same count for the write-slot scheduler at the full size
.PHONY: synth-breakdown-slot_scheduler
synth-breakdown-slot_scheduler: | $(SYN_DIR)
	$(YOSYS) -q -l $(SYN_DIR)/breakdown_slot_scheduler.log \
	  -p 'script syn/breakdown_slot_scheduler.ys; tee -q -o $(SYN_DIR)/breakdown_slot_scheduler.txt stat'
	python3 scripts/syn_breakdown.py $(SYN_DIR)/breakdown_slot_scheduler.txt
