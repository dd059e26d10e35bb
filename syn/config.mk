# =============================================================================
# config.mk : OpenROAD flow configuration for etn_top on ASAP7
# =============================================================================

export PLATFORM         = asap7

# One unit of the shipped build is laid out when ETN_UNIT names it (for
# example ETN_UNIT=engine), else the whole block
export ETN_UNIT        ?=
ifeq ($(ETN_UNIT),)
export DESIGN_NAME      = etn_top
else
export DESIGN_NAME      = etn_$(ETN_UNIT)
endif
export DESIGN_NICKNAME  = $(DESIGN_NAME)

export ETN_ROOT        ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
export VERILOG_FILES    = $(addprefix $(ETN_ROOT)/,$(shell grep -v '^\s*\#' $(ETN_ROOT)/rtl/etn_top.f | grep -v '^\s*$$'))
export VERILOG_INCLUDE_DIRS = $(ETN_ROOT)/rtl
export VERILOG_DEFINES  = -DSYNTHESIS

# Build size, the shipped build unless overridden
export ETN_FEATURES    ?= 64
export ETN_ENGINES     ?= 16
export ETN_DEPTH       ?= 6
export ETN_CLASSES     ?= 4
ifeq ($(ETN_UNIT),)
export VERILOG_TOP_PARAMS = FEATURES $(ETN_FEATURES) ENGINES $(ETN_ENGINES) DEPTH $(ETN_DEPTH) CLASSES $(ETN_CLASSES)
else
# A unit takes the shipped build from its parameter defaults, and its
# interface ports become flat ports that canonicalize.tcl renames
export VERILOG_TOP_PARAMS =
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
endif
export SDC_FILE         = $(ETN_ROOT)/syn/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND       = slang
export SYNTH_ARGS               = -noabc
export ADDER_MAP_FILE          :=

# Every unit stays a module so the cell report can split the count by unit
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 0

# No buffer cells on wires that only pass a net between module ports. With
# every unit kept as a module they came to about 1,000 cells, none of them
# logic, and the flow's netlist readers take the plain assignments instead.
# Placement adds the buffers that drive strength needs.
export SYNTH_INSBUF            ?= 0

# The AND-OR wrapper is inlined before the coarse passes, as canonicalize.tcl explains
export SYNTH_CANONICALIZE_TCL   = $(ETN_ROOT)/syn/canonicalize.tcl

# ABC speed script, because the area script maps to NAND2, NOR2 and INV and adds a third more cells
export ABC_AREA                ?= 0

# Left empty to keep the flow's Kogge-Stone adders, because Brent-Kung saved no cells and lost slack
export SYNTH_OPERATIONS_ARGS   ?=

# RAM macros
export ETN_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
                    fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
                    fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
                    fakeram_256x64 fakeram_256x128 fakeram_512x8 \
                    fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ETN_MACRO_LIBS         = $(foreach m,$(ETN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(ETN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(ETN_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ETN_MACRO_LIBS) $(ETN_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ETN_MACRO_LIBS) $(ETN_BLOCK_LIBS_BC)

# Hold is repaired on estimated parasitics before detailed routing, and the
# extracted ones took up to 12 ps of BC hold slack after it, so the repair
# keeps a margin
export HOLD_SLACK_MARGIN ?= 20

# Hold repair after clock tree synthesis stops at 20 % of the instances in
# buffers. Inputs that load register-file or RAM write pins need more, because
# those pins hold for up to 50 ps and sit late on the clock tree, so these
# units repair from cts_repair.tcl, which repeats the repair while it stops at
# that allowance.
ETN_WIDE_REPAIR_UNITS = decision latency_seq score_reduce event_in spy playback axi_port
ifneq ($(filter $(ETN_UNIT),$(ETN_WIDE_REPAIR_UNITS)),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(ETN_ROOT)/syn/cts_repair.tcl
export ETN_REPAIR_PASSES      = 4
endif

# Floorplan
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY    ?= 0.45

# The bin banks drive 2,688 bin outputs from about 1,100 um2 of cells, so
# their core is sized by the pin count, about 0.15 um of edge a pin
ifeq ($(ETN_UNIT),bin_bank)
export CORE_UTILIZATION = 10
endif

# Units with RAM macros get a fixed core, because the utilization rule leaves
# no room for the macro halos. The engine's leaf RAM is 166.6 um tall.
ETN_CORE_SIDE_engine   = 220
ETN_CORE_SIDE_binning  = 277
ETN_CORE_SIDE_event_in = 90
ETN_CORE_SIDE_playback = 110

# Score reduction, the decision and the latency sequencer hold three 32x46
# register files each. At 30 % utilization their cores are 32 to 44 um wide,
# and the macro placer finds no room for the three macros with their 5 um
# halos (MPL-0003, MPL-0065), so they get 60 um of core.
ETN_CORE_SIDE_score_reduce = 70
ETN_CORE_SIDE_decision     = 70
ETN_CORE_SIDE_latency_seq  = 70

# With two model banks the lane's last cut RAM holds 1,024 words and maps to
# the 2048x39 macro, 166.6 um tall, which needs 177 um of core with its halos
ETN_CORE_SIDE_bin_lane = 200

# Binning holds its eight lanes in two rows, each as tall as the 2048x39 RAM
# of its last step, with the cut queue between them, so its die is taller
# than wide
ETN_CORE_HEIGHT_binning = 383

ETN_CORE_SIDE   := $(ETN_CORE_SIDE_$(ETN_UNIT))
ETN_CORE_HEIGHT := $(or $(ETN_CORE_HEIGHT_$(ETN_UNIT)),$(ETN_CORE_SIDE))
ifneq ($(ETN_CORE_SIDE),)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 $(ETN_CORE_SIDE) $(ETN_CORE_HEIGHT)
export CORE_AREA = 5 5 $(shell expr $(ETN_CORE_SIDE) - 5) $(shell expr $(ETN_CORE_HEIGHT) - 5)
endif

# The 64 cut RAMs and the 4 cut queue RAMs of binning are placed on the power
# strap pitch by a script, because the macro placer put some of the narrow
# ones between two straps
ifeq ($(ETN_UNIT),binning)
export MACRO_PLACEMENT_TCL = $(ETN_ROOT)/syn/binning_macros.tcl
endif

# The 13 node and leaf RAMs of the engine are placed on the strap pitch by a
# script as well, in level order along the read path
ifeq ($(ETN_UNIT),engine)
export MACRO_PLACEMENT_TCL = $(ETN_ROOT)/syn/engine_macros.tcl
endif

# =============================================================================
# Binning with its lanes as hard blocks
# =============================================================================
# With ETN_HIER=1 the lane is laid out as a block of 80 by 190 um with its
# grid and wiring on M5 and below (syn/pdn_lane_block.tcl), and etn_binning
# is laid out with the abstract of that block, from ETN_LANE_ABSTRACT, in
# place of each of its eight lanes. syn/canonicalize.tcl makes the lane a
# black box in the synthesis of etn_binning, and its Liberty views join the
# corner libraries only. The flat binning layout needs more memory in
# detailed routing than the machines have.
export ETN_HIER ?=
ifeq ($(ETN_HIER)$(ETN_UNIT),1bin_lane)
export PDN_TCL            = $(ETN_ROOT)/syn/pdn_lane_block.tcl
export MAX_ROUTING_LAYER  = M5
export MACRO_PLACEMENT_TCL = $(ETN_ROOT)/syn/binning_macros.tcl
export CORE_UTILIZATION   =
export DIE_AREA           = 0 0 80 190
export CORE_AREA          = 5 5 75 185
# Every pin on the bottom edge, the clock pin at its middle, so that the pins
# of both rows of lanes face the channel of etn_binning between the rows
export IO_CONSTRAINTS     = $(ETN_ROOT)/syn/pins_lane_block.tcl
endif

ifeq ($(ETN_HIER)$(ETN_UNIT),1binning)
export ETN_LANE_ABSTRACT ?=
ifeq ($(ETN_LANE_ABSTRACT),)
$(error ETN_LANE_ABSTRACT must name the results folder of the lane block)
endif
export ADDITIONAL_LEFS   += $(ETN_LANE_ABSTRACT)/etn_bin_lane.lef
export ADDITIONAL_GDS    += $(ETN_LANE_ABSTRACT)/6_final.gds
ETN_BLOCK_LIBS_WC         = $(ETN_LANE_ABSTRACT)/etn_bin_lane_WC.lib
ETN_BLOCK_LIBS_BC         = $(ETN_LANE_ABSTRACT)/etn_bin_lane_BC.lib
export PDN_TCL            = $(ETN_ROOT)/syn/pdn_binning_hier.tcl
export CORE_UTILIZATION   =
export DIE_AREA           = 0 0 390 456
export CORE_AREA          = 5 5 385 451
# The clock pin at the end of the channel that every lane clock pin faces,
# and a buffered trunk from it along the channel to the lane clock pins,
# routed on M6 and M7, because the tree builder drove four lanes 290 um apart
# from one buffer. The tree builder balances the flops and queue RAMs below
# clk_top only.
export IO_CONSTRAINTS     = $(ETN_ROOT)/syn/pins_binning_hier.tcl
export PRE_CTS_TCL        = $(ETN_ROOT)/syn/cts_binning_hier.tcl
export CTS_ARGS           = -sink_clustering_enable -repair_clock_nets -clk_nets clk_top
export PRE_GLOBAL_ROUTE_TCL = $(ETN_ROOT)/syn/grt_binning_hier.tcl
endif
