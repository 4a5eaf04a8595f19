export DESIGN_NAME = gz_ela
export PLATFORM = asap7

GZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# SOURCES
# The file list of the shipped build, without its comments and options.
export VERILOG_FILES = $(addprefix $(GZ_ROOT)/,$(filter %.sv,$(shell sed 's@//.*@@' $(GZ_ROOT)/rtl/gz_ela.f)))
export VERILOG_INCLUDE_DIRS = $(GZ_ROOT)/rtl
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(GZ_ROOT)/syn/gz_ela.sdc

# MACROS
# The settings in syn/flow.mk, which gz_lat shares, read this list.
GZ_MACROS = \
  fakeregfile_64x64 \
  fakeregfile_128x64 \
  fakeram7_128x64 \
  fakeram_256x128 \
  fakeram_256x64 \
  fakeram7_2048x39

# ROUTER SEED
# OR_SEED seeds the detailed router alone, and placement takes nothing from
# it. The default seed left one M5 spacing violation between two 8-pin nets
# that the second pass did not clear in over 40 minutes. Seed 11 routed
# clean.
export OR_SEED = 11

include $(GZ_ROOT)/syn/flow.mk
