# Layout of one unit of the small build

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# Design
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SYN_DIR)/fsy.sdc

# Time the reset pins too, since placement buffers the reset net
export FSY_TIME_RESET = 1

# Time the ports against the clock at a register of the unit
export FSY_PORT_REFERENCE = 1

# Corners
# The slow corner leads, so that placement and repair time against it.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrapper
FAKERAMS = 128x64 256x32 256x34 64x256 256x256 2048x39
export ADDITIONAL_LEFS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lef/fakeram7_$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/fakeram7_$(ram).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# A unit whose ports outnumber what the die edge of a 40% core can hold gets a
# lower utilization, so that every port finds a track.
UTILIZATION_fsy_noise_filter = 15
UTILIZATION_fsy_compactor = 25
# The small refinement unit's 166.6 um tall RAM macro needs a 171 um core with its halo, and a 40% core is 103 um
UTILIZATION_small_fsy_polar_refine = 12
# The large refinement unit has the same RAM macro and the same 103 um core at 40%
UTILIZATION_large_fsy_polar_refine = 12
# The large build's 36,984 noise filter ports need a 1,775 um die perimeter
UTILIZATION_large_fsy_noise_filter = 8
# The large build's 18,699 hit window ports need a 898 um die perimeter
UTILIZATION_large_fsy_hit_window = 18
# The large build's 27,859 wire mask ports need a 1,337 um die perimeter
UTILIZATION_large_fsy_wire_mask = 30
# The large build's 16,762 region pairer ports need an 805 um die perimeter
UTILIZATION_large_fsy_region_pairer = 32
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(PNR_BUILD)_$(PNR_UNIT)),$(UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold repair margin
# The large noise filter's port paths lost 1.5 ps of hold in detailed routing
# after the repair had stopped at 0 ps, so its repair aims 10 ps past zero.
HOLD_MARGIN_large_fsy_noise_filter = 10
ifneq ($(HOLD_MARGIN_$(PNR_BUILD)_$(PNR_UNIT)),)
export HOLD_SLACK_MARGIN = $(HOLD_MARGIN_$(PNR_BUILD)_$(PNR_UNIT))
endif

# Put the ports on every track of their layers, since many units have thousands
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Sign-off figures
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_signoff.tcl
