# DESIGN
# The caller names the unit's module (LAYOUT_TOP), the layout (LAYOUT_NAME) and the netlist of
# synthesis (LAYOUT_NETLIST). Every unit is timed with the constraints of synthesis.
LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_NAME)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_HOME)/syn/brq.sdc

# CORNERS
# Slow (SS, 0.63 V, 100 C) and fast (FF, 0.77 V, 25 C). The fakeram macros have a single
# Liberty view, which both corners read.
export CORNER = WC
export CORNERS = WC BC

# MACROS
# The macros are those that the netlist instantiates.
LAYOUT_MACROS := $(sort $(shell grep -ohE '\<fake(ram|regfile)7?_[0-9]+x[0-9]+\>' $(LAYOUT_NETLIST) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# The utilization counts the macros. Units with many ports for their area get a lower one, so
# that the die edge holds every pin.
LAYOUT_UTILIZATION_brq_regs = 30
LAYOUT_UTILIZATION_brq_axim = 20
# The code unit is almost all macros. A smaller die shortens the clock tree and the wires from
# the spectrum macros to spec_rdata, which has little time left after the macro access.
LAYOUT_UTILIZATION_brq_code = 60
LAYOUT_UTILIZATION_DEFAULT = 40

export CORE_UTILIZATION = $(or $(LAYOUT_UTILIZATION_$(LAYOUT_TOP)),$(LAYOUT_UTILIZATION_DEFAULT))
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# TIMING REPAIR
# Hold is repaired to 5 ps before routing, because the routed wires took up to 0.4 ps of hold
# slack at the fast corner from layouts repaired to zero. In the base scheduler (a store
# register into the write data of its memory) and in cd (a delay chain of a lane) the routed
# layout ended below zero after a repair to 5 ps, so those two layouts are repaired to 10 ps.
LAYOUT_HOLD_MARGIN_sched = 10
LAYOUT_HOLD_MARGIN_cd = 10
LAYOUT_HOLD_MARGIN_DEFAULT = 5

export HOLD_SLACK_MARGIN = $(or $(LAYOUT_HOLD_MARGIN_$(LAYOUT_NAME)),$(LAYOUT_HOLD_MARGIN_DEFAULT))
