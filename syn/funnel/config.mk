export DESIGN_NAME = gz_funnel
export PLATFORM = asap7

GZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# SOURCES
# The file list of the shipped build, without its comments and options.
export VERILOG_FILES = $(addprefix $(GZ_ROOT)/,$(filter %.sv,$(shell sed 's@//.*@@' $(GZ_ROOT)/rtl/funnel/gz_funnel.f)))
export VERILOG_INCLUDE_DIRS = $(GZ_ROOT)/rtl
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(GZ_ROOT)/syn/funnel/gz_funnel.sdc

# MACROS
# The default build places eight of these, two banks four macros wide.
GZ_MACROS = fakeram7_2048x39

include $(GZ_ROOT)/syn/flow.mk
