export DESIGN_NAME = lub_top
export DESIGN_NICKNAME = lub
export PLATFORM = asap7

export VERILOG_FILES = $(sort $(wildcard $(dir $(DESIGN_CONFIG))../rtl/*.sv $(dir $(DESIGN_CONFIG))../rtl/common/*.sv))
export VERILOG_INCLUDE_DIRS = $(dir $(DESIGN_CONFIG))../rtl
export SDC_FILE = $(dir $(DESIGN_CONFIG))lub_top.sdc

# netlist of the repository's synthesis step
export SYNTH_NETLIST_FILES ?= $(abspath $(dir $(DESIGN_CONFIG))../build/synth/lub_top.v)

# RAM macros behind the RAM wrapper; they have no GDS
export ADDITIONAL_LEFS = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
