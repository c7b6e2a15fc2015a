# one unit of the design, or the top level, from the netlist of the repository's synthesis step
export DESIGN_NAME ?= lub_cls
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))lub_top.sdc

# register files and single-port RAMs behind the RAM wrappers; they have no GDS
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeram7_64x256.lef fakeregfile_64x64.lef fakeregfile_32x46.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,fakeram7_64x256.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)
export GDS_ALLOW_EMPTY = fake.*

# the platform's halo; one of 2 um left more faults at the macro pins
export MACRO_PLACE_HALO = 10 10

# slow corner for repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.60

# units with more ports than every second M4 and M5 track of the die edge has places for
PIN_DENSE_UNITS = lub_adm lub_recfg lub_csr lub_tx
ifneq ($(filter $(DESIGN_NAME),$(PIN_DENSE_UNITS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# hold is repaired again on the global routes, with a margin for the detailed route
export SKIP_INCREMENTAL_REPAIR ?= 0
export HOLD_SLACK_MARGIN ?= 10

# and once more on the extracted routes, with the touched nets routed again
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))route_hold.tcl
export ROUTE_HOLD_SLACK_MARGIN ?= $(HOLD_SLACK_MARGIN)

# macro pins on the M4 and M5 tracks
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_align.tcl

# reset inputs timed once the repair after placement has buffered them
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl

# The register files keep 0.072 um between their M4 pins and their own M4 power straps, but 131 of
# the 521 pins of fakeram7_64x256 come to 0.060 um of a strap, where M4 keeps 0.072 um from wide
# metal. The rounds of the router are held to eight on the units built from macros, and the exact
# solver at the end of the route takes what they leave.
MACRO_PIN_UNITS = lub_cls lub_alloc lub_buf lub_qm
ifneq ($(filter $(DESIGN_NAME),$(MACRO_PIN_UNITS)),)
export DETAILED_ROUTE_END_ITERATION = 8
endif
