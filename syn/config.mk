# Unit synthesis on ASAP7

# Select the unit
export PLATFORM    = asap7
export DESIGN_NAME = $(TOP)
export DESIGN_NICKNAME = $(if $(JV_NICKNAME),$(JV_NICKNAME),$(TOP))

JV_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

ifeq ($(strip $(TOP)),)
$(error TOP is not set, give the unit name, e.g. TOP=jv_quant)
endif
ifeq ($(wildcard $(JV_ROOT)/rtl/$(TOP).f),)
$(error file list rtl/$(TOP).f not found)
endif

# Flatten the file list, following nested -f lists and dropping repeats
export VERILOG_FILES := $(sort $(shell cd $(JV_ROOT) && \
  list_files() { while read -r word file; do \
    case "$$word" in \
      (-f) list_files < "$$file" ;; \
      (+incdir+*|''|//*) ;; \
      (*) echo "$(JV_ROOT)/$$word" ;; \
    esac; \
  done; }; list_files < rtl/$(TOP).f))
export VERILOG_INCLUDE_DIRS = $(JV_ROOT)/rtl/include
export VERILOG_DEFINES = -DJV_ASAP7_MACROS

export SDC_FILE = $(JV_ROOT)/syn/jv.sdc

# Set top-level parameters, given as name value pairs
export VERILOG_TOP_PARAMS = $(JV_TOP_PARAMS)

# Keep the named units as black boxes, for a top level assembled from unit netlists
export SYNTH_BLACKBOXES = $(JV_BLACKBOXES)

# Synthesis options
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Map with ABC's area script. The speed script repeats its mapping five times and ran for hours on the
# largest units, and the area mapping of jv_ime still met WC setup with 790 ps to spare.
export ABC_AREA = 1

# Map the unit flat, or each distinct module once with JV_HIER=1. The slang
# frontend writes one module per instance, so syn/dedup.tcl merges the copies
# before the flow estimates module sizes.
JV_HIER ?= 0
ifneq ($(JV_HIER),1)
export SYNTH_HIERARCHICAL = 0
else
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(JV_ROOT)/syn/dedup.tcl
export SYNTH_MINIMUM_KEEP_SIZE = 1000
export SYNTH_OPT_HIER = 1
endif

# RAM macros behind jv_ram_sp and jv_ram_1r1w
JV_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(JV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(JV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout

# Take a module of a hierarchical unit netlist instead of synthesizing the unit
ifneq ($(strip $(JV_MODULE)),)
export DESIGN_NAME = $(JV_MODULE)
export SYNTH_NETLIST_FILES = $(JV_NETLIST)
endif

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Placement
export PLACE_DENSITY = 0.60

# Timing repair
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 0
