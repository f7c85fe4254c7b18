# OpenROAD flow configuration of nvp_top for IHP SG13G2, shared by synthesis and layout
NVP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = nvp_top
export DESIGN_NICKNAME = nvp
export PLATFORM = ihp-sg13g2

# flow output under the worktree's build folder
export WORK_HOME ?= $(NVP_ROOT)/build/orfs

# sources in the order of rtl/nvp.f
export VERILOG_FILES = $(addprefix $(NVP_ROOT)/,$(shell grep '^rtl/' $(NVP_ROOT)/rtl/nvp.f))
export VERILOG_INCLUDE_DIRS = $(NVP_ROOT)/rtl
export VERILOG_DEFINES = -D SYNTHESIS -D NVP_USE_MACROS
export SDC_FILE = $(NVP_ROOT)/syn/nvp.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Units stay separate modules, so that cells can be counted per unit. The nets
# between them are left unbuffered, which syn/timing.tcl repairs before timing.
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1

# SRAM macros
PDK_ROOT ?= /opt/pdk
NVP_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
NVP_MACROS := RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS = $(foreach m,$(NVP_MACROS),$(NVP_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(NVP_MACROS),$(NVP_SRAM)/gds/$(m).gds)
export ADDITIONAL_LIBS = $(foreach m,$(NVP_MACROS),$(NVP_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS = $(ADDITIONAL_LIBS)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(NVP_MACROS),$(NVP_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(NVP_MACROS),$(NVP_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# The flow refuses inferred arrays over 4,096 bits, meant to catch RAMs left in
# flops. The effect records of nvp_loop_commit (4,128 bits) are a flop queue on
# purpose, written at one entry per cycle and read at commit, so we raise the
# limit to exactly their size. Every RAM stays a macro.
export SYNTH_MEMORY_MAX_BITS = 4128

# The speed script's five resynthesis rounds take hours on a design of this
# size, so ABC maps for area and OpenROAD repairs timing afterwards.
export ABC_AREA = 1

# Unit parameters, passed as NVP_PARAMS (for example Lanes 2) to make synth
# UNIT= and make pnr. A unit past about 40,000 cells is laid out at reduced size.
export VERILOG_TOP_PARAMS = $(NVP_PARAMS)

# Layout (make pnr)
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export PDN_TCL = $(NVP_ROOT)/syn/pdn.tcl
export NVP_TIME_RESET = 1

# Each rotator stage chains several iterations, and every iteration's sign fans
# out to some forty adder bits. Under the floorplan's wire load model, with those
# nets not yet buffered, the sizing-only repair there ran for half an hour without
# moving the worst path, so nvp_cordic skips it. Placement buffers the nets and
# the later repairs time the unit as usual.
#
# After global routing the setup repair's buffer move put chains of 25 to 37
# single-strength buffers in series on rotator adder nets, 2.3 ns on the worst
# path, so nvp_cordic repairs setup without it. It also repairs to 0.8 ns of
# margin, because the paths lost about 1.5 ns between the placement estimate
# at the clock tree stage and the global route.
ifeq ($(DESIGN_NAME),nvp_cordic)
export REMOVE_ABC_BUFFERS = 1
export SETUP_MOVE_SEQUENCE = unbuffer,sizeup,swap,clone,split
export SETUP_SLACK_MARGIN = 0.8
endif

# RAM banks
# We place the banks of nvp_vrf and nvp_tcm with syn/bank_macros.tcl. On
# nvp_vrf the macro placer stacked them against the core edge with pin rows
# facing channels that the halos keep free of cells, so the logic of a bank
# ended up on its far side, 700 um around it, and global routing gave up on
# those detours. On nvp_tcm it packed the 32 macros in rows 80 um apart, with
# up to two pin rows facing each gap, and global routing was left with about
# 20,000 overflowing cells.
ifneq ($(filter $(DESIGN_NAME),nvp_vrf nvp_tcm),)
export MACRO_PLACEMENT_TCL = $(NVP_ROOT)/syn/bank_macros.tcl
endif

# In columns of back-to-back pairs, nvp_tcm left 21 rows of cells between two
# facing pin rows of different banks, and those rows filled up: the hold
# buffers at the macro pins could not be placed after global routing. So the
# two macros of each bank face each other across a channel of 32 rows, where
# the bank's registers and read select sit, and the halo is cut to 10 um.
#
# The placer puts the AXI slave and most of the unit's own logic, about four
# fifths of the cell area, between the second and third columns, and with the
# columns evenly spaced the Metal2 there runs out of tracks. So the left and
# right halves of the columns stand 900 um apart. The core is sized at 35%
# utilization, so that the four outer gaps stay about 300 um wide and the
# channels between pairs about 100 um high. At 40% placement density the cells
# of the middle gap gathered in its middle third, with 50 um bins up to 47%
# full, and detailed routing was slow to clear, so they are spread to 25%.
ifeq ($(DESIGN_NAME),nvp_tcm)
export NVP_BANK_CHANNEL_ROWS = 32
export MACRO_PLACE_HALO = 10 10
export NVP_BANK_MIDDLE_GAP = 900
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.25
endif

# nvp_loop takes a larger core, because at 40% its first global route can stop
# on GRT-0183, a heap underflow in the router's 3D maze search when it finds no
# path for a net inside its search region. Less congestion leaves that search
# fewer nets to reroute.
ifeq ($(DESIGN_NAME),nvp_loop)
export CORE_UTILIZATION = 35
endif

# Units alone have thousands of ports, more than the default pin spacing fits
# on the edge of a die sized for their cells.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The layout of nvp_cmdq missed setup at the slow corner by 0.077 ns on the
# same-cycle APB read, after +0.31 ns at global routing, and a NOR3 of the
# read select drove a wire with a 1.9 ns slew there. So the unit repairs setup
# to 0.5 ns of margin, and syn/cmdq_io.tcl keeps its APB ports together on the
# top edge, so that the select is placed next to them. Without it, a
# floorplan-only pin placement split those ports between two edges.
ifeq ($(DESIGN_NAME),nvp_cmdq)
export SETUP_SLACK_MARGIN = 0.5
export IO_CONSTRAINTS = $(NVP_ROOT)/syn/cmdq_io.tcl
endif

# The clock tree gives its root nets (clk_i and the net after the first
# buffer) a rule of double spacing, and with the port pins one track apart the
# clk_i pin broke that rule against its neighbours, which detailed routing
# cannot move (two Metal2 spacing errors left in nvp_perm). So the tree is
# built without the rule. The other arguments are the flow's defaults.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -apply_ndr none

# Wire parasitics before routing
# The platform's layer RC gives the global routes of nvp_cordic about 1.4 times
# the extracted capacitance on clock nets and 1.6 times on signal nets, so the
# clock tree came out 0.4 ns slower at the slow corner than extraction found it
# after routing. The hold repair before routing must see the wires as
# extraction will, so nvp_vrf takes syn/layer_rc.tcl, fitted to that
# extraction by syn/layer_rc_fit.py. The other units keep the platform file,
# because their layouts were run with it. The flow sources this file in every
# stage through load.tcl, except detailed placement, which sources the platform
# file again but only reports with it.
#
# Hold repair after detailed routing
# Extraction after detailed routing finds less wire capacitance than the global
# route estimate, so the routed paths are faster than the hold repair saw them,
# and nvp_vrf lost about 0.8 ns of hold at the register file macros' write pins.
# syn/route_hold.tcl repairs hold on the routed design with its extracted
# parasitics and routes the changed nets again. nvp_vrf, nvp_loop, nvp_tcm and
# nvp_issue use it.
ifeq ($(DESIGN_NAME),nvp_vrf)
export LAYER_PARASITICS_FILE = $(NVP_ROOT)/syn/layer_rc.tcl
endif
ifneq ($(filter $(DESIGN_NAME),nvp_vrf nvp_loop nvp_tcm nvp_issue),)
export POST_DETAIL_ROUTE_TCL = $(NVP_ROOT)/syn/route_hold.tcl
export ROUTE_HOLD_SLACK_MARGIN = 0.1
endif

# Flat database
# On the hierarchical database the SPEF read leaves the nets that cross a
# module boundary without their wires, so the repairs there time them short.
# The fetch inputs of nvp_loop reach the loop buffer macros' data pins through
# two gates, and those pins ask for 0.78 ns of hold at the slow corner. The
# hold repairs missed these paths on the hierarchical database and met them on
# the flat one. nvp_vrf (A_ADDR of a bank macro) and nvp_tcm (A_DIN of bank 2)
# missed hold in the same way at the macros of their bank wrappers, and
# nvp_issue had only 0.07 ns of setup slack after global routing, timed there
# without the wires between its submodules.
ifneq ($(filter $(DESIGN_NAME),nvp_loop nvp_vrf nvp_tcm nvp_issue),)
export OPENROAD_HIERARCHICAL = 0
endif

# nvp_issue's first layout left 28,851 violations after the first iteration of
# detailed routing, so its cells are spread further, and the setup repair
# aims 0.3 ns above zero for the wires that the spreading adds.
ifeq ($(DESIGN_NAME),nvp_issue)
export PLACE_DENSITY = 0.45
export SETUP_SLACK_MARGIN = 0.3
endif
