# UNITS
# One configuration lays out every unit. UNIT names the module, NETLIST its
# synthesized netlist, and MACROS the memory macros that it holds.
PNR_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/swr_top.sdc

# CORNERS
# Timing closes at the slow corner and hold is repaired at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
# Register files leave their pin column open, so macros go onto the via grid.
export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/pnr/macro_tracks.tcl

# FLOORPLAN
# Small units with thousands of pins take a die sized by their pins, which
# four layers fit at about 35 a micron of edge. The synchronizer and the input
# registers are a few cells, and their die is sized for the power grid. The
# detector and the DDNP unit leave room for wires, around the memory macros
# and at the DDNP unit's pins.
UTILIZATION_swr_tad = 10
UTILIZATION_swr_mon = 35
UTILIZATION_swr_fe  = 35
UTILIZATION_swr_reset_sync = 1
UTILIZATION_swr_adc_reg    = 10
UTILIZATION_swr_det = 35
UTILIZATION_swr_ddnp = 40
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),50)
export PLACE_DENSITY    = 0.60

# HOLD
# Hold into the detector's register files (50 ps of library hold at their
# write data) lost up to 12 ps from the repair to the routed design, so the
# detector's repair keeps 30 ps in hand.
HOLD_MARGIN_swr_det = 30
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(UNIT)),0)

# PINS
# The bank contents reach most units whole, so a unit has thousands of
# ports, many of them unread. Pins take every track on four layers to fit
# them on the edge of a die sized by its cells.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# CHECKS
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/checks.tcl

# HOLD CELLS
# Every DDNP table copy takes the bank contents straight from the ports, so
# hold repair pads about 6,600 endpoints by up to 390 ps, and chains of
# buffers crowded the die's edge beside those pins. The platform's hold cells,
# which it bars with every other xp cell, do that with fewer cells.
ifeq ($(UNIT),swr_ddnp)
override export DONT_USE_CELLS = *x1p*_ASAP7* HA*xp*_ASAP7* SDF* ICG* \
  $(foreach letter,A B C D E F G I J K L M N O P Q R S T U V W X Y Z,$(letter)*xp*_ASAP7*)
endif
