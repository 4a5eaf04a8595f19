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
# The settings in syn/flow.mk, which gz_ela shares, read this list.
GZ_MACROS = \
  fakeregfile_64x64 \
  fakeregfile_128x64

include $(GZ_ROOT)/syn/flow.mk
