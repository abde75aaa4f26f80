export PLATFORM = asap7

# DESIGN
# A unit run sets CZ_SYN_TOP to the unit's module and CZ_SYN_UNIT_SDC to the
# constraints the Makefile derives for it from constraints.sdc.
CZ_SYN_TOP ?= cz_top
export DESIGN_NAME = $(CZ_SYN_TOP)
export DESIGN_NICKNAME = $(CZ_SYN_TOP)

# SOURCES
# Files and include folders come from the same lists that lint and simulation
# read, so the flow never carries its own copy.
CZ_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
CZ_REPO := $(abspath $(CZ_SYN_DIR)/..)
CZ_LISTS := $(addprefix $(CZ_REPO)/,$(shell sed -n 's/^-f[[:space:]]*//p' $(CZ_REPO)/rtl/cz_top.f)) \
            $(CZ_REPO)/rtl/cz_top.f

export VERILOG_FILES = $(addprefix $(CZ_REPO)/,$(shell grep -hv '^[-+]' $(CZ_LISTS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CZ_REPO)/,$(shell sed -n 's/^+incdir+//p' $(CZ_LISTS)))
export VERILOG_DEFINES = -D CZ_ASAP7_MACROS -D CZ_ASAP7_CELLS
export SDC_FILE = $(or $(CZ_SYN_UNIT_SDC),$(CZ_SYN_DIR)/constraints.sdc)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# ABC maps every kept module on its own. Flat, the wide equality compares of
# the tag and hazard tables put the whole chip into one choice computation,
# which did not end. Modules below the platform's keep size are flattened
# into their parents.
export SYNTH_HIERARCHICAL = 1
# The chip run synthesizes its units on their own and reads them here as
# black boxes. The keep-size pass has no area for a black box and stops, so
# the top's run keeps every module instead.
export SYNTH_BLACKBOXES = $(CZ_SYN_BLACKBOXES)
ifneq ($(strip $(CZ_SYN_BLACKBOXES)),)
export SYNTH_MINIMUM_KEEP_SIZE =
endif
export ADDER_MAP_FILE :=

# MACROS
# The macros come in from their LIB views as black boxes. Our simulation models
# stay out of the file list, because their local parameters would reach the
# black-box instances.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = $(or $(CZ_PNR_MACRO_HALO),2 2)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
# make pnr sets CZ_PNR_UTIL and CZ_PNR_DENSITY per run from its table, and
# CZ_SYN_UNIT_SDC to the unit's layout SDC.
export CORE_UTILIZATION = $(or $(CZ_PNR_UTIL),45)
export PLACE_DENSITY_LB_ADDON = $(or $(CZ_PNR_DENSITY),0.20)
export VERILOG_TOP_PARAMS = $(CZ_PNR_PARAMS)
# Hold repair may add this percentage of the design's instances as buffers
# (the flow's default is 20).
export CZ_PNR_HOLD_BUFFER_PERCENT = $(or $(CZ_PNR_HOLD_BUFFERS),20)
# CTS balances the macros' clock pins with the registers' as plain sinks.
# With the flow's insertion delay handling the tile bank's SRAM clock pins
# were reached about 220 ps after its registers, and the data inputs of the
# SRAMs missed hold by up to 259 ps. The macros' liberty arcs count from the
# clock pin itself.
# A run with CZ_PNR_MACRO_TREE set gives the macros' clock pins a tree of
# their own, balanced with the registers' tree, in clusters of at most two
# pins within 10 um. As plain sinks the register files' clock pins (25 fF
# each) are left out of the leaf clusters and hang on the tree's last level,
# which put eight of them about 100 um from their buffer on sb_release.
CZ_CTS_MACRO_ARGS = $(if $(CZ_PNR_MACRO_TREE),-macro_clustering_size 2 \
  -macro_clustering_max_diameter 10,-no_insertion_delay)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets $(CZ_CTS_MACRO_ARGS)
# Hold repair after CTS and after global routing fixes to this slack in ps.
# It sees estimated wires, and the extracted ones after detailed routing can
# take a few ps more from a hold path (up to 15 ps in the packet join).
export HOLD_SLACK_MARGIN = $(or $(CZ_PNR_HOLD_MARGIN),0)
# The platform's own script is kept, and ours adds the recovery and removal
# checks at the asynchronous reset pins. The platform's configuration is read
# after this file, so the setting needs override.
override export PLATFORM_TCL = $(CZ_SYN_DIR)/pnr_platform.tcl
