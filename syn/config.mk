# Coriander-FRB layout settings for OpenROAD-flow-scripts on ASAP7

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)
RAM_NAMES := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64
REGFILE_NAMES := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACRO_NAMES := $(RAM_NAMES) $(REGFILE_NAMES)

# The unit to lay out, cor_top or one of its units, and a name for its build
# sizes, so that runs at other sizes keep their own folders
UNIT ?= cor_top
SIZE_NAME ?= full
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = coriander
export FLOW_VARIANT = $(UNIT)_$(SIZE_NAME)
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
#
# The register-file abstracts leave a 0.076 um strip of open M4 between their
# left-edge pins and their M4 power rails, where the router leaves spacing,
# end-of-line and short violations. The layout reads copies, written into the
# build folder, whose M4 obstruction covers the whole body as the fakeram7
# abstracts' does. An obstruction only takes routing room away. The Liberty
# models stay the platform's.
ABSTRACT_DIR = $(abspath $(or $(WORK_HOME),.))/abstracts
REGFILE_LEFS = $(foreach macro,$(REGFILE_NAMES),$(ABSTRACT_DIR)/$(macro).lef)
ifneq ($(words $(wildcard $(REGFILE_LEFS))),$(words $(REGFILE_NAMES)))
  PLATFORM_LEF_DIR := $(or $(FLOW_HOME),$(abspath $(dir $(firstword $(MAKEFILE_LIST)))))/platforms/$(PLATFORM)/lef
  ABSTRACT_STATUS := $(shell python3 $(SYN_DIR)/widen_obstructions.py $(PLATFORM_LEF_DIR) $(ABSTRACT_DIR) \
    $(REGFILE_NAMES) >&2; echo $$?)
  ifneq ($(ABSTRACT_STATUS),0)
    $(error the register-file abstracts could not be written to $(ABSTRACT_DIR))
  endif
endif
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef) $(REGFILE_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. Pins may take every track, and the memory manager, whose
# two 512-bit buses give it about 5,800 pins, gets a die large enough for them.
# The FFT is spread wider, because at 40% and a density of 0.60 the router
# left 345 shorts and spacing violations on M5 and M6 in one congested region
# of its die.
SPREAD_UNITS := cor_fft
export CORE_UTILIZATION ?= $(if $(filter cor_mem,$(UNIT)),15,$(if $(filter $(SPREAD_UNITS),$(UNIT)),35,40))
export PLACE_DENSITY ?= $(if $(filter $(SPREAD_UNITS),$(UNIT)),0.50,0.60)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The netlist comes from the project's synthesis step. The reset port is timed
# from the floorplan on (see cor_top.sdc).
export COR_RESET_TIMED = 1

# The port delays count from the clock tree of the unit (see cor_top.sdc)
export COR_PORTS_FROM_TREE = 1

# Timing repair margins and the hold repair of port paths after the clock tree.
# The engine's paths from its window macros to the accumulator registers lost
# up to 22 ps of hold slack between the clock tree repair and the routed
# extraction, and the normalizer's SK close registers 15 ps at BC, so those
# two units are repaired to a wider hold margin.
WIDE_HOLD_UNITS := cor_dedisp cor_normalize
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= $(if $(filter $(WIDE_HOLD_UNITS),$(UNIT)),40,10)
export POST_CTS_TCL = $(SYN_DIR)/pnr_hold.tcl

# Limit the clock skew of the engine's tree. Without a limit its clock
# arrivals spread over about 540 ps, and the port delays, which count their
# minimum from the earliest sink and their maximum from the latest, then need
# hundreds of picoseconds of hold buffers on every input path to a late
# register. The other units meet hold with the tree built without a limit.
ifeq ($(UNIT),cor_dedisp)
  export CTS_ARGS = -max_skew 100
endif

# Stop the detailed router after a bounded number of passes, so that a layout
# that does not converge still ends with its violation count, which fails the
# report
export DETAILED_ROUTE_END_ITERATION ?= 10

# Write the sign-off report of both corners after the final extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_signoff.tcl
