export PLATFORM = asap7
export DESIGN_NAME = kl_lpm
export DESIGN_NICKNAME = kl_lpm

KL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# size variant: full, or small for layout (every root and walk-stage memory at 1K lines)
export FLOW_VARIANT ?= full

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
KL_MACROS += fakeram_256x128
endif

export ADDITIONAL_LEFS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macro placement and gds
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
