# one configuration for every unit: the make include sets PNR_UNIT and PNR_NETLIST

export PLATFORM          = asap7
export DESIGN_NAME       = nv_$(PNR_UNIT)
export DESIGN_NICKNAME   = nv_$(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/unit.sdc

# slow corner for the flow's single-corner steps, both corners for timing and repair
export CORNER       = WC
export CORNERS      = WC BC

# every macro kind that the RAM wrapper can choose
PNR_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 \
             fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

# the macros have one typical corner, which stands in at both
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export GDS_ALLOW_EMPTY  = fake.*

# nv_intra's hundreds of fakeregfile_32x46 bring about 150 pins each out on one 16.8 um edge, and a 2 um halo left
# global routing short of tracks around them
MACRO_PLACE_HALO_intra  = 6 6
export MACRO_PLACE_HALO = $(or $(MACRO_PLACE_HALO_$(PNR_UNIT)),2 2)

# floorplan and placement
# nv_axi's hold buffers on its wide input buses need more room than 40 % leaves for global routing
CORE_UTILIZATION_axi   = 25
CORE_UTILIZATION_intra = 20
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0
export POST_CTS_TCL        = $(PNR_DIR)/cts_hold.tcl
