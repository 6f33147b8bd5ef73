# OpenROAD flow configuration of Eaves-RS on ASAP7

EV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7

# Design and sources
# The layout build is the default. make synth and synth-unit set the top, the
# file list and the extra files on the command line.
export DESIGN_NAME ?= ev_top_layout
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
EV_FILELISTS ?= $(EV_ROOT)/rtl/ev_top.f
EV_EXTRA_FILES ?= $(EV_ROOT)/syn/ev_top_layout.sv

ev_uniq = $(if $1,$(firstword $1) $(call ev_uniq,$(filter-out $(firstword $1),$1)))
ev_flist_words := $(foreach list,$(EV_FILELISTS),$(shell sed -e 's#//.*##' $(list)))

export VERILOG_FILES = $(call ev_uniq,$(EV_ROOT)/rtl/pkg/ev_pkg.sv $(addprefix $(EV_ROOT)/,\
	$(filter-out +incdir+%,$(ev_flist_words))) $(EV_EXTRA_FILES))
export VERILOG_INCLUDE_DIRS = $(call ev_uniq,$(addprefix $(EV_ROOT)/,\
	$(patsubst +incdir+%,%,$(filter +incdir+%,$(ev_flist_words)))) $(EV_ROOT)/rtl/pkg)
export VERILOG_DEFINES = -D EV_ASAP7_MACROS -D EV_ASAP7_CELLS
export SDC_FILE = $(EV_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang

# A layout partition is elaborated RTL written by syn/partition.tcl, which the built-in
# Verilog reader takes
ifneq ($(EV_PART_NETLIST),)
export VERILOG_FILES = $(EV_PART_NETLIST)
export VERILOG_INCLUDE_DIRS =
export SYNTH_HDL_FRONTEND =
export EV_PART_PASS = $(EV_PART_NETLIST:.v=.pass)
endif
# SAT-based resource sharing (the share pass) does not finish on the default build
export SYNTH_ARGS = -noabc -noshare
# The platform adder map places HAxp5 half adders, which the platform otherwise
# keeps out of the design, so adders are left to the generic mapping and ABC
export ADDER_MAP_FILE =

# Macros: the RAM wrapper tiles every RAM of 1,024 bits or more onto these two
EV_MACROS = fakeram_512x8 fakeram_256x64
export ADDITIONAL_LEFS = $(foreach macro,$(EV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(EV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: slow (WC) for setup, fast (BC) for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
export PDN_TCL = $(EV_ROOT)/syn/pdn.tcl
# A part with more ports than its core edge holds gets a larger core
export PRE_FLOORPLAN_TCL = $(EV_ROOT)/syn/floorplan.tcl
# Keep the macros off the die edge. The AXI ports put about 1,750 pins around it, and
# macros packed against the edge trap the port logic behind them, where the detailed
# placer cannot legalize it.
export RTLMP_BOUNDARY_WT = 0

# Timing repair. The repair after global route reroutes after every move, and on a loaded
# machine it ran for 38 and 37 minutes on two parts whose only failing paths were
# combinational from port to port, which no resizing fixes. We skip it and repair hold
# after clock tree synthesis with 20 ps to spare for the routed wires instead.
export SKIP_INCREMENTAL_REPAIR = 1
export HOLD_SLACK_MARGIN = 20

# Layout parts with macros. The macro placer lines the macros up along one edge, and
# with the default 2 um halos the gap between two macros holds no standard-cell row
# (rows start MACRO_ROWS_HALO_X from a macro), so clock buffers placed there cannot be
# legalized. A 6 um halo leaves an 8 um strip of rows in every gap, and the lower
# utilization gives the area that the halos take back. Every part whose netlist
# instantiates a macro gets these settings.
EV_PART_MACRO_HALO = 6 6
EV_PART_MACRO_UTILIZATION = 30
ifneq ($(EV_PART_NETLIST),)
EV_PART_HAS_MACROS := $(shell grep -q -m1 '^ *fakeram_' $(EV_PART_NETLIST) 2>/dev/null && echo 1)
endif
ifeq ($(EV_PART_HAS_MACROS),1)
export MACRO_PLACE_HALO = $(EV_PART_MACRO_HALO)
export CORE_UTILIZATION = $(EV_PART_MACRO_UTILIZATION)
endif

# Parts with many small macros get a fixed core and a grid of macros, given as the core
# side in um and the number of macro rows in EV_PART_MACRO_GRID_<part>, and
# syn/macro_rows.tcl places the macros with standard-cell rows in every gap. Packed by
# the macro placer with 6 um halos, such macros cover the whole core at 30 % (MPL-0065
# on the transposer's 118 um core), and at 20 % the larger core of the transposer was
# routed with some 2,000 violations left around the packed macros. The sides give
# about 30 % utilization, or more room where a row of macros needs the width.
EV_PART_MACRO_GRID_xform_transpose = 120 2
EV_PART_MACRO_GRID_kes = 140 2
EV_PART_MACRO_GRID_seq = 150 2
EV_PART_MACRO_GRID_spad = 200 2
EV_PART_MACRO_GRID_loc_store = 240 4
EV_PART_MACRO_GRID := $(EV_PART_MACRO_GRID_$(DESIGN_NAME:ev_part_%=%))
ifneq ($(EV_PART_MACRO_GRID),)
EV_PART_CORE_SIDE := $(word 1,$(EV_PART_MACRO_GRID))
EV_PART_DIE_SIDE := $(shell echo $$(($(EV_PART_CORE_SIDE) + 2 * $(CORE_MARGIN))))
EV_PART_CORE_END := $(shell echo $$(($(EV_PART_CORE_SIDE) + $(CORE_MARGIN))))
export CORE_UTILIZATION =
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(EV_PART_CORE_END) $(EV_PART_CORE_END)
export DIE_AREA = 0 0 $(EV_PART_DIE_SIDE) $(EV_PART_DIE_SIDE)
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(EV_ROOT)/syn/macro_rows.tcl
export EV_MACRO_ROWS = $(word 2,$(EV_PART_MACRO_GRID))
endif
