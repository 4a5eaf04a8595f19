export DESIGN_NAME = gz_lat
export PLATFORM = asap7

GZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# SOURCES
# The file list of the shipped build, without its comments and options.
export VERILOG_FILES = $(addprefix $(GZ_ROOT)/,$(filter %.sv,$(shell sed 's@//.*@@' $(GZ_ROOT)/rtl/lat/gz_lat.f)))
export VERILOG_INCLUDE_DIRS = $(GZ_ROOT)/rtl
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(GZ_ROOT)/syn/lat/gz_lat.sdc

# MACROS
GZ_MACROS = \
  fakeregfile_64x64 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(GZ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one Liberty view, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
# Times are in ps.
export HOLD_SLACK_MARGIN = 20

# MACRO PINS
# gz_ela's hook, which moves every fakeregfile_128x64 onto the tracks where
# its pins route clean.
export POST_MACRO_PLACE_TCL = $(GZ_ROOT)/syn/align_macro_pins.tcl

# FANOUT AND RESET TIMING
# gz_ela's hooks. The synchronized reset is unbuffered until repair_design
# after global placement, so only data pins are timed until then, and the
# floorplan turns recovery and removal checks on again before it writes its
# constraints.
export PRE_FLOORPLAN_TCL = $(GZ_ROOT)/syn/floorplan_rules.tcl
export POST_FLOORPLAN_TCL = $(GZ_ROOT)/syn/reset_pins_timed.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(GZ_ROOT)/syn/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(GZ_ROOT)/syn/data_pins_only.tcl

# ROUTING
export POST_GLOBAL_ROUTE_TCL = $(GZ_ROOT)/syn/hold_margin_off.tcl
export POST_DETAIL_ROUTE_TCL = $(GZ_ROOT)/syn/route_again.tcl

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(GZ_ROOT)/syn/signoff.tcl
