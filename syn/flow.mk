# MACROS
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
export POST_MACRO_PLACE_TCL = $(GZ_ROOT)/syn/align_macro_pins.tcl

# FANOUT AND RESET TIMING
# The floorplan sets a fanout limit of 32, which the later steps keep, so that
# repair_design builds trees for nets with many loads.
# The synchronized reset reaches every asynchronous clear (some 16,400 in
# gz_ela) and is first buffered by repair_design after global placement. Until then only data pins
# are timed, so that the unbuffered net does not steer sizing and placement.
# The floorplan turns recovery and removal checks on again before it writes its
# constraints, because write_sdc carries the setting into every later step.
export PRE_FLOORPLAN_TCL = $(GZ_ROOT)/syn/floorplan_rules.tcl
export POST_FLOORPLAN_TCL = $(GZ_ROOT)/syn/reset_pins_timed.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(GZ_ROOT)/syn/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(GZ_ROOT)/syn/data_pins_only.tcl

# ROUTING
export POST_GLOBAL_ROUTE_TCL = $(GZ_ROOT)/syn/hold_margin_off.tcl
export POST_DETAIL_ROUTE_TCL = $(GZ_ROOT)/syn/route_again.tcl

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(GZ_ROOT)/syn/signoff.tcl
