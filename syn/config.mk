SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME ?= pys_lpm_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
FILE_LIST ?= $(RTL_DIR)/pys_lpm.f
export VERILOG_FILES ?= $(addprefix $(RTL_DIR)/,$(filter %.sv %.v,$(shell cat $(FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export VERILOG_DEFINES = -DPYS_LPM_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)constraints.sdc

# SYNTHESIS
# Modules above SYNTH_MINIMUM_KEEP_SIZE gate equivalents keep their
# hierarchy, so the statistics give the area of every unit.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
export ADDER_MAP_FILE =

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2

# A unit laid out alone has a pin for every bit of its ports, several thousand
# on the wide update paths, so the pins take two layers in each direction at
# every track. A smaller core keeps the clock tree, and with it the hold delay
# that the inputs need, short.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
export PRE_CTS_TCL = $(SYN_DIR)hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)hold.tcl
export HOLD_SLACK_MARGIN = 10

# UNIT FLOORPLANS
# The own logic of the update walk has 3,840 registers, and about 3,200 of
# them take an input port through one or two gates, so each needs the clock
# latency as hold delay. The clock pin sits in the middle of an edge and the
# tree has larger clusters, one level fewer, which takes 40 ps off the
# latency at WC. The placer picks the left edge for 2,800 of the 7,265 pins,
# and with a pin at every track the hold buffers beside them had no
# horizontal track left, so the pins keep a free track between them on a
# longer edge.
ifeq ($(DESIGN_NAME),pys_lpm_upd_walk)
  export CORE_UTILIZATION = 20
  export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks
  export IO_CONSTRAINTS = $(SYN_DIR)clock_pin.tcl
  export CTS_CLUSTER_SIZE = 50
  export CTS_CLUSTER_DIAMETER = 100
endif

# Each full timing update of the update arbiter takes minutes, because OpenSTA
# keeps an arrival tag per input delay and the arbiter has one per input bit.
# The flow's step reports are left out, and pnr_check.tcl still times the
# final layout.
ifeq ($(DESIGN_NAME),pys_lpm_upd_arb)
  export SKIP_REPORT_METRICS = 1
endif

# The head-bit macros of the allocator sequencers are 166.6 um tall, more than
# the square core of the default utilisation, so the sequencers get a fixed
# die with the macros in a row at the left edge (place_macros.tcl). A bank's
# sequencer holds one macro and the result memory's three. Die pins routed
# across a macro have only M6 above it, which overflowed, so no pin is placed
# on the edges beside the macro row. The logic fills a fifth of the column
# beside the macros. At the default placement density it gathered in the
# middle at 50 to 60 percent, where most detailed-router violations were M2
# spacing at cell pins, so it is spread over the whole column.
ifeq ($(DESIGN_NAME),pys_lpm_alloc_seq)
  export CORE_UTILIZATION =
  export PLACE_DENSITY = 0.30
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)place_macros.tcl
  ifeq ($(strip $(VERILOG_TOP_PARAMS)),MemIndex 20)
    export DIE_AREA = 0 0 120 190
    export CORE_AREA = 2.16 2.16 117.72 187.92
    export PLACE_PINS_ARGS = -exclude left:* -exclude top:0-90 -exclude bottom:0-90
  else
    export DIE_AREA = 0 0 64 184
    export CORE_AREA = 2.16 2.16 61.56 181.44
    export PLACE_PINS_ARGS = -exclude left:* -exclude top:0-32 -exclude bottom:0-32
  endif
endif

# The memories place their macros as an array of facing pairs
# (macro_array.tcl) in a fixed core, so the router reaches every macro pin
# from a channel. In the node bank and the root table the rows are cut around
# every macro and the only placement region is the gap between the two macro
# rows, so the registers and the clock tree stay compact. The clock pin sits
# beside that region (clock_pin.tcl).
# The registers of the node bank sit in a strip 446 um long, so every clock
# path runs about 450 um from the pin at the left edge. A tree of BUFx12f
# reaches the flops about 60 ps sooner than one of BUFx24, which saves about
# a tenth of the hold buffers in front of the input registers.
ifeq ($(DESIGN_NAME),pys_lpm_node_bank)
  export CTS_BUF_LIST = BUFx12f_ASAP7_75t_R
  export DIE_AREA = 0 0 450 402
  export CORE_AREA = 2 2 448 400
  export MACRO_ARRAY_COLUMNS = 16
  export MACRO_ARRAY_ROW_GAP = 54
  export MACRO_ROWS_HALO_X = 7
  export MACRO_ROWS_HALO_Y = 7
endif
ifeq ($(DESIGN_NAME),pys_lpm_root_table)
  export DIE_AREA = 0 0 122 492
  export CORE_AREA = 2 2 120 490
  export MACRO_ARRAY_COLUMNS = 4
  export MACRO_ARRAY_ROW_GAP = 144
  export MACRO_ROWS_HALO_X = 7
  export MACRO_ROWS_HALO_Y = 7
endif
ifeq ($(DESIGN_NAME),pys_lpm_result_mem)
  export DIE_AREA = 0 0 930 1124
  export CORE_AREA = 2 2 928 1122
  export MACRO_ARRAY_COLUMNS = 32
endif
ifneq ($(MACRO_ARRAY_COLUMNS),)
  export CORE_UTILIZATION =
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_array.tcl
  export IO_CONSTRAINTS = $(SYN_DIR)clock_pin.tcl
  export MACRO_ARRAY_CHANNEL ?= 12
  export MACRO_ARRAY_PAIR_GAP ?= 2
  export MACRO_ARRAY_ROW_GAP ?= 14
endif
