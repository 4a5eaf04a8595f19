# PLACE AND ROUTE
# The stock flow runs with laypnr in place of openroad and takes the gatesyn
# netlist as it is, so the flow's own synthesis step only copies it.
PNR_EXE := $(shell command -v laypnr)
PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_VARIANT ?= base
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(PNR_WORK) \
  FLOW_VARIANT=$(PNR_VARIANT) \
  OPENROAD_EXE=$(PNR_EXE) \
  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/synth/$(TOP).v) \
  NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(TOP)/$(PNR_VARIANT)
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(TOP)/$(PNR_VARIANT)
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(TOP)/$(PNR_VARIANT)
PNR_OBJECTS = $(PNR_WORK)/objects/asap7/$(TOP)/$(PNR_VARIANT)
