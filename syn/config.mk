export OCN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
OCN_TOP ?= ocn_top
export DESIGN_NAME = $(OCN_TOP)
export DESIGN_NICKNAME = $(OCN_TOP)

# the build's file list, whose sizes are set by +define+ lines over rtl/ocn.f
OCN_LIST ?= rtl/ocn.f
export VERILOG_FILES = $(addprefix $(OCN_ROOT)/,$(shell grep -v -e '^[-+#/]' -e '^$$' $(OCN_ROOT)/rtl/ocn.f))
export VERILOG_DEFINES = -D OCN_RAM_MACROS \
  $(patsubst +define+%,-D %,$(shell grep '^+define+' $(OCN_ROOT)/$(OCN_LIST)))
export SDC_FILE = $(OCN_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Flat mapping with the speed script did not finish in hours on the full
# design, so each unit above the flow's keep size is mapped on its own, with
# the area script.
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1
export ADDER_MAP_FILE =

# slow corner for timing, fast corner kept for hold once the design is placed
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros the RAM wrappers can instantiate
OCN_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(OCN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(OCN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# place and route (make pnr), sized for the reduced build
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 25
export SETUP_SLACK_MARGIN ?= 10
