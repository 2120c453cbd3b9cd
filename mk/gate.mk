IVERILOG ?= iverilog
VVP ?= vvp
GATE_TIME ?= /usr/bin/time

GATE_DIR := $(BUILD)/gate
GATE_SYN_DIR := $(GATE_DIR)/syn
GATE_RESULTS = $(abspath $(GATE_SYN_DIR))/results/asap7/kl_lpm
GATE_STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_STDCELL_MODELS = $(wildcard $(GATE_STDCELL_DIR)/*RVT*.v) $(GATE_STDCELL_DIR)/empty.v
GATE_MACRO_MODELS := $(wildcard syn/macros/*.sv)
GATE_SYN_TIMEOUT ?= 14400

# Both netlists keep the hierarchy (the flow's SYNTH_HIERARCHICAL). A flat synthesis of the 1K-line
# build was stopped by the out-of-memory killer after 80 minutes, at 8 GB, as it entered gate mapping.

# The macros that kl_ram picks at the testbench's and the layout's sizes are given here, because the
# small variant's list in the flow configuration lacks fakeram7_128x64, which the update side uses
# at 1K lines.
GATE_MACROS := fakeram7_2048x39 fakeram_256x64 fakeram7_256x32 fakeram_512x8 fakeram7_64x28 \
  fakeram_256x128 fakeram7_128x64
GATE_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(GATE_SYN_DIR)) \
  NUM_CORES=$(SYN_CORES) SYNTH_HIERARCHICAL=1 "KL_MACROS=$(GATE_MACROS)"

# the sizes of the top-level testbench, read from its package
gate_tb_size = $(or $(shell sed -n 's/^ *localparam int unsigned TB_$(1) = \([0-9]*\);.*/\1/p' \
  dv/tb/kl_tb_pkg.sv),$(error TB_$(1) not found in dv/tb/kl_tb_pkg.sv))
GATE_TB_SIZES = ROOT_FENCE_LINES=$(call gate_tb_size,ROOT_FENCE_LINES) \
  ROOT_RUN_LINES=$(call gate_tb_size,ROOT_RUN_LINES) \
  STAGE_FENCE_LINES=$(call gate_tb_size,STAGE_FENCE_LINES) \
  STAGE_RUN_LINES=$(call gate_tb_size,STAGE_RUN_LINES) \
  STAGE_LEAF_LINES=$(call gate_tb_size,STAGE_LEAF_LINES) \
  RECORD_COUNT=$(call gate_tb_size,RECORD_COUNT)
gate_size = $(patsubst $(1)=%,%,$(filter $(1)=%,$(GATE_TB_SIZES)))

# The testbench's sizes go to the flow as top-level parameters of a variant of its own. They are
# passed in the environment, because the flow hands its command line on to a shell that splits
# the quoted array values.
GATE_TEST_PARAMS = ROOT_FENCE_LINES $(call gate_size,ROOT_FENCE_LINES) \
  ROOT_RUN_LINES $(call gate_size,ROOT_RUN_LINES) \
  STAGE_FENCE_LINES '{8{$(call gate_size,STAGE_FENCE_LINES)}} \
  STAGE_RUN_LINES '{8{$(call gate_size,STAGE_RUN_LINES)}} \
  STAGE_LEAF_LINES '{8{$(call gate_size,STAGE_LEAF_LINES)}} \
  RECORD_COUNT $(call gate_size,RECORD_COUNT)

GATE_SMALL_NETLIST = $(GATE_RESULTS)/small/1_2_yosys.v
GATE_TEST_NETLIST = $(GATE_RESULTS)/gate_test/1_2_yosys.v

# $(1) is the variant, $(2) the environment. The variant's results are removed first, because the
# flow does not redo synthesis when only the parameters change.
define gate_synth
	@mkdir -p $(GATE_SYN_DIR)
	MAKEFLAGS= $(2) $(GATE_FLOW) FLOW_VARIANT=$(1) clean_synth >/dev/null
	@start=$$(date +%s); \
	MAKEFLAGS= $(2) timeout -k 60 $(GATE_SYN_TIMEOUT) $(GATE_FLOW) FLOW_VARIANT=$(1) synth; status=$$?; \
	case $$status in \
	  0) echo "gate netlist $(1): flow synthesis took $$(( $$(date +%s) - start )) s" ;; \
	  124|137) echo "gate netlist $(1): FAILED, stopped at the limit of $(GATE_SYN_TIMEOUT) s"; exit 1 ;; \
	  *) echo "gate netlist $(1): FAILED, flow synthesis ended with status $$status"; exit 1 ;; \
	esac
	@test -s $@ || { echo "gate netlist $(1): FAILED, $@ missing"; exit 1; }
endef

$(GATE_SMALL_NETLIST): $(RTL) $(RTL_F) syn/config.mk syn/constraint.sdc mk/gate.mk
	$(call gate_synth,small,)

$(GATE_TEST_NETLIST): $(RTL) $(RTL_F) syn/config.mk syn/constraint.sdc mk/gate.mk dv/tb/kl_tb_pkg.sv
	$(call gate_synth,gate_test,VERILOG_TOP_PARAMS="$(GATE_TEST_PARAMS)")

.PHONY: gate-netlists pnr-gate-reset pnr-gate-test
gate-netlists: $(GATE_SMALL_NETLIST) $(GATE_TEST_NETLIST)

gate_check_models = test -f $(GATE_STDCELL_DIR)/empty.v && \
  test $(words $(wildcard $(GATE_STDCELL_DIR)/*RVT*.v)) -ge 5 || \
  { echo "$(1): FAILED, asap7 cell models missing under $(GATE_STDCELL_DIR)"; exit 1; }

# ---------------------------------------------------------------- reset from X
# the 1K-line netlist from X in Icarus, with the cells' and the macros' own models
GATE_RESET_CYCLES ?= 64
GATE_RESET_DIR = $(GATE_DIR)/reset

pnr-gate-reset: $(GATE_SMALL_NETLIST)
	@$(call gate_check_models,pnr-gate-reset)
	@mkdir -p $(GATE_RESET_DIR)
	@command -v $(IVERILOG) >/dev/null && command -v $(VVP) >/dev/null || \
	  { echo "pnr-gate-reset: FAILED, $(IVERILOG) or $(VVP) not found"; exit 1; }
	@start=$$(date +%s); \
	$(GATE_TIME) -f '%e s %M KB' -o $(GATE_RESET_DIR)/compile.time \
	  $(IVERILOG) -g2012 -o $(GATE_RESET_DIR)/kl_gate_reset_tb.vvp -s kl_gate_reset_tb \
	  dv/gate/kl_gate_reset_tb.sv $(GATE_SMALL_NETLIST) $(GATE_STDCELL_MODELS) $(GATE_MACRO_MODELS) \
	  >$(GATE_RESET_DIR)/compile.log 2>&1 || \
	  { tail -n 20 $(GATE_RESET_DIR)/compile.log; echo "pnr-gate-reset: FAILED, iverilog"; exit 1; }; \
	echo "pnr-gate-reset: compiled in $$(cat $(GATE_RESET_DIR)/compile.time)"; \
	$(GATE_TIME) -f '%e s %M KB' -o $(GATE_RESET_DIR)/run.time \
	  $(VVP) -n $(GATE_RESET_DIR)/kl_gate_reset_tb.vvp +CYCLES=$(GATE_RESET_CYCLES) \
	  >$(GATE_RESET_DIR)/run.log 2>&1; status=$$?; \
	tail -n 45 $(GATE_RESET_DIR)/run.log; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS gate-level reset' $(GATE_RESET_DIR)/run.log; then \
	  echo "pnr-gate-reset: FAILED (vvp status $$status), see $(GATE_RESET_DIR)/run.log"; exit 1; \
	fi; \
	echo "pnr-gate-reset: pass, simulated in $$(cat $(GATE_RESET_DIR)/run.time)"

# ---------------------------------------------------------------- top-level test
# One top-level test on the netlist at the testbench's sizes, in Verilator with the cells' own
# models. The netlist is renamed kl_lpm_netlist and sits behind dv/gate/kl_lpm.sv, and the backdoor
# interface is replaced by one that stops the test at any access, so the test must need none.
GATE_TEST ?= cmd_fifo_init
GATE_TEST_SEED = $(or $(shell awk '$$1 == "$(GATE_TEST)" { print $$2; exit }' dv/tests/top.list), \
  $(error $(GATE_TEST) not in dv/tests/top.list))
GATE_TEST_DIR = $(GATE_DIR)/test
GATE_TEST_BIN = $(GATE_TEST_DIR)/Vkl_tb_top
GATE_TEST_DEFINES = $(foreach size,$(GATE_TB_SIZES),+define+KL_GATE_$(size))

$(GATE_TEST_DIR)/kl_lpm_netlist.v: $(GATE_TEST_NETLIST)
	@mkdir -p $(@D)
	sed 's/^module kl_lpm(/module kl_lpm_netlist(/' $< >$@
	@test $$(grep -c '^module kl_lpm_netlist(' $@) -eq 1 || \
	  { echo "pnr-gate-test: FAILED, no single top module kl_lpm in $<"; exit 1; }

# the testbench's own file list, with the RTL packages, the netlist and the cell and macro models
# in place of the RTL, and the backdoor replaced
$(GATE_TEST_DIR)/tb.f: dv/tb/tb.f $(RTL_F) mk/gate.mk $(GATE_TEST_DIR)/kl_lpm_netlist.v
	@mkdir -p $(@D)
	@grep -q '^-f rtl/kl_lpm.f$$' $< && grep -q '^dv/tb/kl_tb_backdoor_if.sv$$' $< || \
	  { echo "pnr-gate-test: FAILED, dv/tb/tb.f no longer names rtl/kl_lpm.f and the backdoor"; exit 1; }
	@{ sed -n '/^-f rtl\/kl_lpm.f$$/q; p' $<; \
	  grep '_pkg\.sv$$' $(RTL_F); \
	  echo $(GATE_TEST_DIR)/kl_lpm_netlist.v; \
	  for file in $(GATE_STDCELL_MODELS) $(GATE_MACRO_MODELS); do echo $$file; done; \
	  echo dv/gate/kl_lpm.sv; \
	  sed -n '/^-f rtl\/kl_lpm.f$$/,$$p' $< | sed '1d; s:^dv/tb/kl_tb_backdoor_if.sv$$:dv/gate/kl_tb_backdoor_if.sv:'; \
	} >$@

$(GATE_TEST_BIN): $(GATE_TEST_DIR)/tb.f $(wildcard dv/tb/*) dv/gate/kl_lpm.sv dv/gate/kl_tb_backdoor_if.sv
	@$(call gate_check_models,pnr-gate-test)
	@start=$$(date +%s); \
	$(GATE_TIME) -f '%e s %M KB' -o $(GATE_TEST_DIR)/build.time \
	  $(VERILATOR) $(SIM_FLAGS) -Wno-SPECIFYIGN $(GATE_TEST_DEFINES) --top-module kl_tb_top \
	  --Mdir $(GATE_TEST_DIR)/obj -o $(abspath $@) -f $(GATE_TEST_DIR)/tb.f \
	  >$(GATE_TEST_DIR)/build.log 2>&1 || \
	  { tail -n 40 $(GATE_TEST_DIR)/build.log; echo "pnr-gate-test: FAILED, verilator build"; exit 1; }; \
	echo "pnr-gate-test: built in $$(cat $(GATE_TEST_DIR)/build.time)"

pnr-gate-test: $(GATE_TEST_BIN)
	@$(GATE_TIME) -f '%e s %M KB' -o $(GATE_TEST_DIR)/run.time \
	  $(GATE_TEST_BIN) +TEST=$(GATE_TEST) +SEED=$(GATE_TEST_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_TEST_SEED) >$(GATE_TEST_DIR)/run.log 2>&1; status=$$?; \
	tail -n 20 $(GATE_TEST_DIR)/run.log; \
	if [ $$status -ne 0 ] || grep -q '^FAIL' $(GATE_TEST_DIR)/run.log || \
	  ! grep -q '^PASS $(GATE_TEST) seed=$(GATE_TEST_SEED)$$' $(GATE_TEST_DIR)/run.log; then \
	  echo "pnr-gate-test: FAILED, $(GATE_TEST) seed $(GATE_TEST_SEED) on the netlist (status $$status)"; \
	  exit 1; \
	fi; \
	echo "pnr-gate-test: pass, $(GATE_TEST) seed $(GATE_TEST_SEED) on the netlist in $$(cat $(GATE_TEST_DIR)/run.time)"
