# OpenROAD flow configuration for ASAP7

ABZ_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ABZ_FILE_LIST ?= $(ABZ_ROOT)/rtl/abz_top.f

# Design and sources
export DESIGN_NAME ?= abz_top
export DESIGN_NICKNAME = abadan_cde
export FLOW_VARIANT ?= $(DESIGN_NAME)
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Skip the SAT-based resource sharing pass, because it stalls on the flattened design and its
# shared operators would add a mux level in front of each adder
export SYNTH_OPERATIONS_ARGS = -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v -noshare
export VERILOG_FILES = $(addprefix $(ABZ_ROOT)/,$(shell grep -v '^[+-]' $(ABZ_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(ABZ_ROOT)/rtl/include
export VERILOG_DEFINES = -D ABZ_ASAP7_MACROS
export SDC_FILE = $(ABZ_ROOT)/syn/constraint.sdc

# Adders stay as generic logic, so no adder map
export ADDER_MAP_FILE :=

# Keep large modules apart, so that technology mapping runs on each alone and the timing
# report can give figures per unit from one run
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000

# No array of more than 4,096 bits may stay in flops
export SYNTH_MEMORY_MAX_BITS = 4096

# RAM macros used by the wrappers
ABZ_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
             fakeram7_256x32 fakeram_256x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(ABZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ABZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Core utilization (percent) of the blocks that do not fit the default. The copier's 64 macros
# take about 68,000 um2 with their halos, more than the core at 30%, so its core leaves routing
# channels between the macro columns. The dies of the pin-bound command blocks are sized for
# their ports, because at 30% the dispatch block has 2,360 pin places for its 3,274 port bits.
# A window lane is macro-bound like the copier, because its 32 macros take about 34,000 um2
# with their halos and its core at 30% has 33,200 um2. The encoder's literal table, laid out as
# abz_ram_1r1w, has four macros that take 4,300 um2 with their halos in a core of 3,800 um2
# at 30%, and 15% leaves room for them in two rows.
UTILIZATION_abz_inf_copy              = 20
UTILIZATION_abz_cmd_dispatch          = 13
UTILIZATION_abz_cmd_fetch             = 24
UTILIZATION_abz_cmd_load              = 24
UTILIZATION_abz_cmd_regs              = 20
UTILIZATION_abz_lz_window_lane        = 20
UTILIZATION_abz_ram_1r1w              = 15
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(DESIGN_NAME)),30)

# Pin layers
# The fetch, state load and dispatch blocks have 5,926, 4,561 and 6,059 port bits, and with pins
# on M4 and M5 alone their dies would have to grow below 8% utilization, where detailed routing
# of the fetch block passed 11 GB. Their pins also go on M6 and M7, which nearly doubles the pin
# places along each edge (9,604 on the fetch block's die at 15%).
PIN_LAYERS_abz_cmd_fetch              = 2
PIN_LAYERS_abz_cmd_load               = 2
PIN_LAYERS_abz_cmd_dispatch           = 2
export IO_PLACER_H = $(if $(PIN_LAYERS_$(DESIGN_NAME)),M4 M6,M4)
export IO_PLACER_V = $(if $(PIN_LAYERS_$(DESIGN_NAME)),M5 M7,M5)
export PLACE_DENSITY ?= 0.60

# Macro channels
# Every fakeram and fakeregfile macro has all its signal pins in one column on M4 along one
# side edge. A 10 um halo at the sides leaves a 20 um channel. Rows stop 6 um from each macro,
# so a pin column keeps 6 um free for its routes (a 2 um halo put two columns of 150 pins in
# 4 um), and the 8 um of rows in the middle hold the drivers and hold buffers of a pin column
# that faces the back of the next macro (a 6 um halo left such a channel without rows).
# The RAM rule of rtl/prim/abz_ram_pkg.sv counts the same halo, and make lint fails when the
# two differ.
export MACRO_PLACE_HALO = 10 2
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2

# Hold margin
# Hold repair at the clock tree and global routing stages works to this margin (ps) in blocks
# where the routed parasitics left a hold violation after repair to zero. In the output queue
# and in the code pass a macro write address missed at BC (by 4.5 ps and 0.01 ps).
HOLD_MARGIN_abz_lz_outq               = 20
HOLD_MARGIN_abz_huff_pass             = 20
export HOLD_SLACK_MARGIN ?= $(or $(HOLD_MARGIN_$(DESIGN_NAME)),0)

# Hold buffers at the macro write pins (syn/repair_buffers.tcl)
export PRE_CTS_TCL = $(ABZ_ROOT)/syn/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ABZ_ROOT)/syn/repair_buffers.tcl

export TMPDIR = /tmp
