# ============================================================================
# config.mk : ASAP7 layout settings of one jj_dll unit
# ============================================================================

# Unit module and build, set on the command line
UNIT  ?= jj_power_mgr
BUILD ?= 4-64-4

JJ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
JJ_SIZE := $(subst -, ,$(BUILD))

# ============================================================================
# Design
# ============================================================================

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# A unit is read from the RTL, with the RAM wrapper and the clock gate
# swapped for their macro and ICG mappings as in synthesis. A part of a unit
# is read from the netlist that syn/pnr/part.py cut from the elaborated
# block (PART_NETLIST), which has both mappings already.
JJ_MAPPED := $(patsubst rtl/common/jj_sram_sp.sv,syn/jj_sram_sp_macro.sv,\
               $(patsubst rtl/common/jj_clock_gate.sv,syn/jj_clock_gate_cell.sv,\
                 $(shell cat $(JJ_ROOT)/rtl/jj_dll.f)))

ifeq ($(PART_NETLIST),)
export VERILOG_FILES := $(addprefix $(JJ_ROOT)/,$(JJ_MAPPED))
export VERILOG_TOP_PARAMS = LANES $(word 1,$(JJ_SIZE)) DEPTH $(word 2,$(JJ_SIZE)) \
                            CLASSES $(word 3,$(JJ_SIZE))
else
export VERILOG_FILES := $(PART_NETLIST)
endif
export SDC_FILE           = $(JJ_ROOT)/syn/constraints.sdc

# ============================================================================
# Synthesis
# ============================================================================

# A unit's interface ports become flat ports named like the synthesis
# netlist (lane.tx_switch_arm). The interfaces take their default
# parameters there, which match the build only while CLASSES is 4.
ifeq ($(PART_NETLIST),)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --allow-toplevel-iface-ports
endif
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

# ============================================================================
# Libraries and corners
# ============================================================================

JJ_MACRO = fakeram7_64x256

export ADDITIONAL_LEFS = $(FLOW_HOME)/platforms/asap7/lef/$(JJ_MACRO).lef
export ADDITIONAL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(JJ_MACRO).lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2

# The RAM macros stand in two columns with a routing channel on their pin
# edges (syn/pnr/macro_plan.tcl), which also sizes the core of their unit
export MACRO_PLACEMENT_TCL = $(JJ_ROOT)/syn/pnr/macros.tcl

# Hold repair on every macro data pin fed by a port (syn/pnr/repair.tcl)
export PRE_CTS_TCL          = $(JJ_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(JJ_ROOT)/syn/pnr/route_repair.tcl

# In a reorder half detailed routing takes 10 to 25 ps from the hold slack
# of the macro write data that the repair after global routing leaves, so
# that repair aims 25 ps above zero. A margin in the repair after the clock
# tree doubles the hold buffers, and placement cannot legalize them all.
ifneq ($(filter jj_reorder_half_even jj_reorder_half_odd,$(UNIT)),)
export JJ_ROUTE_HOLD_MARGIN = 25
endif

# The reset synchronizer and the clock gate are a few cells, and a core
# sized from their area is narrower than one pitch of the M5 and M6 straps.
# The FEC decoder has more pins (4,110) than the edge of a core at 45%
# utilization can place, so its core is sized at 40%. Any other unit or
# part whose pins need a longer edge has its utilization lowered by
# syn/pnr/floorplan.tcl.
export PRE_FLOORPLAN_TCL = $(JJ_ROOT)/syn/pnr/floorplan.tcl
export JJ_PIN_LAYERS     = $(IO_PLACER_H) $(IO_PLACER_V)

ifneq ($(filter jj_reset_sync jj_clock_gate,$(UNIT)),)
export DIE_AREA          = 0 0 16 16
export CORE_AREA         = 2 2 14 14
else ifeq ($(UNIT),jj_fec_dec)
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
else
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
endif

# ============================================================================
# Reports
# ============================================================================

export POST_FINAL_REPORT_TCL = $(JJ_ROOT)/syn/pnr/corners.tcl
