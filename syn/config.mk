export PLATFORM = asap7

ifeq ($(SYN_ROOT),)
  SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
endif

SYN_TOP ?= atl_top
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)$(SYN_TAG)

export VERILOG_FILES = $(SYN_FILES)
export VERILOG_DEFINES = -D ATL_ASAP7 -D SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SYNTH_SLANG_ARGS ?=
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc

# The CRC column tables are constant ROMs of 140 and 141 words that synthesis rounds up to
# 256 words, 6,144 bits. Every writable array stays at or under 4,096 bits or is a macro.
export SYNTH_MEMORY_MAX_BITS = 8192

# The final ABC pass does not get through the whole block as one flat netlist in an hour, so
# atl_top is mapped module by module. The unit wrappers stay flat unless SYN_HIER is 1.
ifeq ($(SYN_TOP),atl_top)
  export SYNTH_HIERARCHICAL = 1
endif

# A report run (SYN_HIER=1) keeps every module that has logic. The platform flattens modules
# below 1,000 NAND2 equivalents, which would fold the small groups of a unit into their parents.
ifeq ($(SYN_HIER),1)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 0
endif

# Both corners, with the SRAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Hold is repaired with some margin, because the slack after detailed routing and extraction
# moves by a few picoseconds from the estimate the repair works on. At the scheduler's candidate
# macro the write data lost 20 to 23 ps of hold between that estimate and the routed netlist,
# which the macro's 50 ps hold time leaves no room for, so that run repairs the macro's pins
# with 45 ps (syn/hold_repair.tcl). A 40 ps margin on every path of the run put hold buffers on
# setup paths and took 30 ps of WC setup from the record registers.
export HOLD_SLACK_MARGIN ?= 20
ifeq ($(SYN_TOP),atl_sched_syn)
  export MACRO_HOLD_SLACK_MARGIN ?= 45
endif
# Timing repair hook: buffer limit and macro hold margin, see syn/hold_repair.tcl
export PRE_CTS_TCL = $(SYN_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_ROOT)/syn/hold_repair.tcl

# The scheduler wrapper has 2,810 port bits. At 45% its global route overflowed by two tracks
# at the pins of one edge, so its die is larger. The other runs keep 45%.
# The pin placer puts each pin on the free slot nearest its logic at its default spacing, so the
# scheduler's pins crowded one corner of the die, where the global route overflowed at 40% and
# at 35% alike. Three tracks between pins make the 2,810 pins fill most of the four edges, so
# no edge or corner takes more than its share and two free tracks stay between neighbouring
# pins for the wires that leave them.
ifeq ($(SYN_TOP),atl_sched_syn)
  export CORE_UTILIZATION ?= 40
  export PLACE_PINS_ARGS ?= -min_distance 3 -min_distance_in_tracks
endif
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export SKIP_LAST_GASP ?= 1
