# Layout of one unit of psc_top on ASAP7
#
# The make call gives DESIGN_NAME, the unit's module, and SYNTH_NETLIST_FILES, its netlist.

export PLATFORM = asap7

export SDC_FILE = $(dir $(DESIGN_CONFIG))psc_unit.sdc

# RAM macros of the wrapper
PSC_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach m,$(PSC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PSC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for the steps, both corners for the timer
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Pins on every track rather than every second one, because a unit has up to 6,000 port bits
# around a small core
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
