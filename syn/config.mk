# ============================================================================
# config.mk : OpenROAD flow settings for Headland-DFE on ASAP7
# ============================================================================

HLD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
HLD_REPO    := $(abspath $(HLD_SYN_DIR)/..)
HLD_SRC     ?= $(HLD_REPO)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

# HLD_TOP selects a unit when the full design is too large for one run.
HLD_TOP     ?= hld_dfe_top

export PLATFORM             = asap7
export DESIGN_NAME          = $(HLD_TOP)
export DESIGN_NICKNAME      = hld_dfe

HLD_FILES := $(shell cd $(HLD_SRC) && bash $(HLD_REPO)/scripts/flist.sh rtl/hld_dfe.f)
ifeq ($(strip $(HLD_FILES)),)
  $(error config.mk: rtl/hld_dfe.f lists no source under $(HLD_SRC))
endif

export VERILOG_FILES        = $(addprefix $(HLD_SRC)/,$(HLD_FILES))
export VERILOG_INCLUDE_DIRS = $(HLD_SRC)/rtl/include
export VERILOG_DEFINES      = -D HLD_ASAP7_MACROS
export SDC_FILE             = $(HLD_SYN_DIR)/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND   = slang
# Instances with the same parameters share one module, so that each unit is
# mapped once rather than once per instance (the four transmit paths, the
# sixteen pulse generators of a path).
export SYNTH_SLANG_ARGS     = --disable-instance-caching=false
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# Every unit is kept as its own module so that the cell report gives the
# area of each unit.
export SYNTH_HIERARCHICAL   = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

# ----------------------------------------------------------------------------
# Memories
# ----------------------------------------------------------------------------

# The flow refuses a memory above SYNTH_MEMORY_MAX_BITS, so HLD_ASAP7_MACROS
# maps the large arrays onto these macros.
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                              $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                              $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# The cosine and sine table of the pulse builder (256 x 32 bits) is a
# constant case statement that Yosys reads as a ROM and maps to gates. The
# limit is raised from 4,096 bits to its size so that the check still stops
# any larger array.
export SYNTH_MEMORY_MAX_BITS = 8192

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Layout (make pnr)
# ----------------------------------------------------------------------------

# make pnr runs one unit at a time: HLD_TOP names its module and
# HLD_UNIT_DEFINES holds the size macros of a reduced configuration (see
# syn/pnr_units.mk). The defines change sizes in rtl/include/hld_defs.vh
# only; the RTL is the same.
HLD_UNIT_DEFINES ?=
export VERILOG_DEFINES     += $(HLD_UNIT_DEFINES)

# Floorplan and placement. A unit's core is sized from its cell area; the
# density leaves room for the buffers and resizing of timing repair.
HLD_CORE_UTILIZATION ?= 45
HLD_CORE_ASPECT_RATIO ?= 1
HLD_PLACE_DENSITY    ?= 0.60
export CORE_UTILIZATION    = $(HLD_CORE_UTILIZATION)
export CORE_ASPECT_RATIO   = $(HLD_CORE_ASPECT_RATIO)
export CORE_MARGIN         = 2
export PLACE_DENSITY       = $(HLD_PLACE_DENSITY)

# Repair every failing endpoint, not only the worst 5 %, after placement,
# clock tree synthesis and global routing.
export TNS_END_PERCENT     = 100

# Hold is repaired to 10 ps rather than to zero, because detailed routing can
# take a few picoseconds off a hold slack repaired on global-route parasitics
# (a table macro pin ended 1.3 ps short at BC).
export HOLD_SLACK_MARGIN   = 10

# Per-corner worst setup and hold slack, unrouted nets and cell counts after
# routing, read by scripts/pnr_report.py.
export POST_FINAL_REPORT_TCL = $(HLD_SYN_DIR)/report_pnr.tcl
