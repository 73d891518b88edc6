# Coriander-FRB layout settings for OpenROAD-flow-scripts on ASAP7

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)
MACRO_NAMES := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export DESIGN_NAME = cor_top
export DESIGN_NICKNAME = coriander
export PLATFORM = asap7

# Sources from the flattened top list that "make lists" writes, without the
# macro simulation models
TOP_LIST ?= $(PROJECT_DIR)/build/lists/cor_top.f
ifeq ($(wildcard $(TOP_LIST)),)
  $(error $(TOP_LIST) is missing, run "make lists" in the project first)
endif
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES := $(addprefix $(PROJECT_DIR)/,$(filter-out rtl/asap7/fake%,$(shell cat $(TOP_LIST))))
export SDC_FILE = $(SYN_DIR)/cor_top.sdc

# Macros
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
