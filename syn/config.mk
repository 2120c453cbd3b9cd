export PLATFORM = asap7

KL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# variant: full, small (every root and walk-stage memory at 1K lines), or one unit of the
# full-size design (unit_<name>), which keeps the sizes that kl_lpm gives it
export FLOW_VARIANT ?= full

# the root sizes that kl_lpm gives every unit that holds or writes root lines
KL_ROOT_SIZES = ROOT_FENCE_LINES 2048 ROOT_RUN_LINES 16384
KL_UNIT_root_stage = kl_root_stage $(KL_ROOT_SIZES)
KL_UNIT_walk1 = kl_walk_stage STAGE 1 FENCE_LINES 24576 RUN_LINES 98304 LEAF_LINES 12288
KL_UNIT_walk2 = kl_walk_stage STAGE 2 FENCE_LINES 8192 RUN_LINES 32768 LEAF_LINES 4096
KL_UNIT_walk3 = kl_walk_stage STAGE 3 FENCE_LINES 4096 RUN_LINES 32768 LEAF_LINES 8192
KL_UNIT_walk4 = kl_walk_stage STAGE 4 FENCE_LINES 4096 RUN_LINES 32768 LEAF_LINES 4096
KL_UNIT_walk5 = kl_walk_stage STAGE 5 FENCE_LINES 1024 RUN_LINES 12288 LEAF_LINES 1536
KL_UNIT_walk6 = kl_walk_stage STAGE 6 FENCE_LINES 1024 RUN_LINES 12288 LEAF_LINES 1536
KL_UNIT_walk7 = kl_walk_stage STAGE 7 FENCE_LINES 1024 RUN_LINES 8192 LEAF_LINES 1024
KL_UNIT_walk8 = kl_walk_stage STAGE 8 FENCE_LINES 1024 RUN_LINES 8192 LEAF_LINES 1024
KL_UNIT_result_stage = kl_result_stage
KL_UNIT_front_end = kl_front_end INIT_DEPTH 98304
KL_UNIT_completion_buffer = kl_completion_buffer
KL_UNIT_epoch_tracker = kl_epoch_tracker
KL_UNIT_csr = kl_csr NUM_ECC_SOURCES 43

# update side
KL_STAGE_SIZES = STAGE_FENCE_LINES '{24576,8192,4096,4096,1024,1024,1024,1024} \
  STAGE_RUN_LINES '{98304,32768,32768,32768,12288,12288,8192,8192} \
  STAGE_LEAF_LINES '{12288,4096,8192,4096,1536,1536,1024,1024}
KL_UNIT_cmd_dispatch = kl_cmd_dispatch
KL_UNIT_cmd_dispatch_b = kl_cmd_dispatch BUILD_B 1
KL_UNIT_result_writer = kl_result_writer
KL_UNIT_change_engine = kl_change_engine $(KL_STAGE_SIZES)
# the engine by part: one of its eight contexts, and the engine with the contexts as black boxes
KL_UNIT_change_context = kl_change_context STAGE_RUN_LINES '{98304,32768,32768,32768,12288,12288,8192,8192} \
  STAGE_LEAF_LINES '{12288,4096,8192,4096,1536,1536,1024,1024} INDEX 0
KL_UNIT_change_engine_rest = $(KL_UNIT_change_engine)
KL_UNIT_root_publisher = kl_root_publisher $(KL_ROOT_SIZES)
KL_UNIT_record_agent = kl_record_agent NUM_CLIENTS 9 RECORD_W 20
KL_UNIT_slot_scheduler = kl_slot_scheduler $(KL_ROOT_SIZES) \
  $(KL_STAGE_SIZES)
KL_UNIT_slot_port_mux = kl_slot_port_mux REQUESTERS 2
KL_UNIT_alloc_mux = kl_alloc_mux
KL_UNIT_scrubber = kl_scrubber $(KL_ROOT_SIZES) $(KL_STAGE_SIZES)

# build b's own units, and the units whose parameters differ in build b
KL_UNIT_host_generation = kl_host_generation ENTRIES 4 GENERATION_BITS 18
KL_UNIT_host_table = kl_host_table LINES 8192 GENERATION_BITS 18 QUERIES 4
KL_UNIT_csr_b = kl_csr NUM_ECC_SOURCES 48 BUILD_B 1

# the allocator's pools take the stage sizes and the reserves that kl_lpm computes, and the
# record units that kl_lpm leaves to allocation
KL_UNIT_node_alloc = kl_node_alloc $(KL_ROOT_SIZES) $(KL_STAGE_SIZES) \
  RECORD_UNITS 649216 STAGE_RESERVE '{68,68,68,68,68,68,34,34} STAGE_LEAF_RESERVE '{8{16}} \
  STAGE_FENCE_RESERVE '{2,2,2,2,2,2,1,1} ROOT_RESERVE 102 ROOT_FENCE_RESERVE 3 UNIT_W 20 RESERVE_W 6

# layouts of make pnr: the 1K-line build (every root and walk-stage memory at 1K lines), one unit
# of kl_lpm at a time, or past 40,000 cells by part. A part is a module inside a unit, laid out at
# the parameters it has there. The rest of its unit is laid out with each part as a black box
# (KL_PNR_BOXES_<layout>: instance path=part layout), timed against the port budgets.
include $(KL_ROOT)/syn/layouts.mk

ifneq ($(filter unit_%,$(FLOW_VARIANT)),)
KL_UNIT_SPEC = $(KL_UNIT_$(patsubst unit_%,%,$(FLOW_VARIANT)))
else ifneq ($(filter pnr_%,$(FLOW_VARIANT)),)
KL_UNIT_SPEC = $(KL_PNR_$(patsubst pnr_%,%,$(FLOW_VARIANT)))
KL_BOXES = $(KL_PNR_BOXES_$(patsubst pnr_%,%,$(FLOW_VARIANT)))
endif

ifneq ($(filter unit_% pnr_%,$(FLOW_VARIANT)),)
ifeq ($(KL_UNIT_SPEC),)
$(error unknown unit or layout variant $(FLOW_VARIANT))
endif
export DESIGN_NAME = $(firstword $(KL_UNIT_SPEC))
export VERILOG_TOP_PARAMS = $(wordlist 2,$(words $(KL_UNIT_SPEC)),$(KL_UNIT_SPEC))
else
export DESIGN_NAME = kl_lpm
endif
export DESIGN_NICKNAME = kl_lpm

ifeq ($(FLOW_VARIANT),small)
export VERILOG_TOP_PARAMS = ROOT_FENCE_LINES 1024 ROOT_RUN_LINES 1024 \
  STAGE_FENCE_LINES '{8{1024}} STAGE_RUN_LINES '{8{1024}}
endif

# sources
export VERILOG_FILES = $(addprefix $(KL_ROOT)/,$(shell sed -e 's://.*::' $(KL_ROOT)/rtl/kl_lpm.f))
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(KL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# macros that kl_ram picks at each size
KL_MACROS = fakeram7_2048x39 fakeram_256x64 fakeram7_256x32 fakeram_512x8 fakeram7_64x28
ifeq ($(FLOW_VARIANT),small)
KL_MACROS += fakeram_256x128 fakeram7_128x64
endif
# the update side's memories may take any shape that kl_ram knows
KL_UPDATE_UNITS = cmd_dispatch cmd_dispatch_b result_writer change_engine change_context \
  change_engine_rest root_publisher record_agent slot_scheduler node_alloc slot_port_mux alloc_mux \
  scrubber host_generation host_table
ifneq ($(filter $(addprefix unit_,$(KL_UPDATE_UNITS)) pnr_%,$(FLOW_VARIANT)),)
KL_MACROS += fakeram7_256x256 fakeram_256x128 fakeram7_128x64
endif

export ADDITIONAL_LEFS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The engine without its contexts keeps them as black boxes, and OpenROAD reads them as macros
# from views that make writes first. Yosys must not read the liberty view, because its
# instances carry parameters that the view does not declare.
ifeq ($(FLOW_VARIANT),unit_change_engine_rest)
export SYNTH_BLACKBOXES = kl_change_context
export SYNTH_CANONICALIZE_TCL = $(KL_ROOT)/syn/black_box_contexts.tcl
ADDITIONAL_LEFS += $(WORK_HOME)/black_box/kl_change_context.lef
ifeq ($(filter do-yosys%,$(MAKECMDGOALS)),)
ADDITIONAL_LIBS += $(WORK_HOME)/black_box/kl_change_context.lib
endif
endif

# A layout's black boxes: the canonicalize step turns each boxed instance into a cell of its part
# layout, whose views make writes from the part's ports before synthesis.
ifneq ($(KL_BOXES),)
export KL_PNR_BOX_MAP = $(KL_BOXES)
export SYNTH_CANONICALIZE_TCL = $(KL_ROOT)/syn/pnr_boxes.tcl
KL_BOX_PARTS = $(sort $(foreach box,$(KL_BOXES),$(lastword $(subst =, ,$(box)))))
ADDITIONAL_LEFS += $(foreach part,$(KL_BOX_PARTS),$(WORK_HOME)/black_box/kl_part_$(part).lef)
ADDITIONAL_LIBS += $(foreach part,$(KL_BOX_PARTS),$(WORK_HOME)/black_box/kl_part_$(part).lib)
endif

# Layout settings. make pnr writes the die and core area of a layout after its synthesis: a square
# core for the cells and macros at KL_PNR_UTILIZATION, or larger where the port pins need it.
KL_PNR_UTILIZATION = 0.40
KL_PNR_MARGIN = 2
ifneq ($(filter pnr_%,$(FLOW_VARIANT)),)
-include $(WORK_HOME)/floorplan-$(FLOW_VARIANT).mk
export PLACE_DENSITY = 0.60
# Pins at the placer's default of two tracks apart left the detailed router of the port
# multiplexer (5,144 pins) with thousands of violations and 17 GB after 18 minutes.
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks
export MACRO_PLACEMENT_TCL = $(KL_ROOT)/syn/pnr_macros.tcl
export POST_MACRO_PLACE_TCL = $(KL_ROOT)/syn/pnr_macro_blockages.tcl
export PDN_TCL = $(KL_ROOT)/syn/pnr_pdn.tcl
# Hold is repaired on global-route parasitics, and extraction after routing has found up to 9 ps
# less hold slack than that repair saw, so hold repair aims at a margin above zero.
export HOLD_SLACK_MARGIN = 20
export PRE_DETAIL_PLACE_TCL = $(KL_ROOT)/syn/pnr_hooks.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(KL_ROOT)/syn/pnr_hooks.tcl
export PRE_CTS_TCL = $(KL_ROOT)/syn/pnr_hooks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KL_ROOT)/syn/pnr_hooks.tcl
# The reset input reaches every register unbuffered until placement, so timing repair before
# placement only works on that net. Buffering at placement takes it on.
export REMOVE_ABC_BUFFERS = 1
endif

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macro placement and gds
export MACRO_PLACE_HALO = 2 2
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2
export GDS_ALLOW_EMPTY = (fake|kl_part_).*
