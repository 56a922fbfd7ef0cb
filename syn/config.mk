# one unit of the switch as its own top; make pnr names the unit
export DESIGN_NAME ?= ol_csr
export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(DESIGN_DIR)/../build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE = $(DESIGN_DIR)/ol_switch.sdc

# every macro that the RAM wrappers can choose
MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram_256x64 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 5 5

# the router reaches macro pins along their own layer, never by a via
export POST_PDN_TCL = $(DESIGN_DIR)/macro_pins.tcl

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60

# timing repair: hold is padded a little past zero, for the fast corner
export HOLD_SLACK_MARGIN ?= 10
export TNS_END_PERCENT = 100

# the reset paths are timed from the clock tree on
export PRE_CTS_TCL = $(DESIGN_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff.tcl
