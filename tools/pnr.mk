# PLACE AND ROUTE
# The stock flow runs with laypnr in place of openroad and takes the gatesyn
# netlist as it is, so the flow's own synthesis step only copies it.
# $(call pnr_flow,CONFIG,WORK,NETLIST) runs one block from its own config.mk
# and netlist in its own work folder.
PNR_EXE := $(shell command -v laypnr)
PNR_VARIANT ?= base
PNR_CORES ?= 4
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) \
  FLOW_VARIANT=$(PNR_VARIANT) \
  OPENROAD_EXE=$(PNR_EXE) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) \
  NUM_CORES=$(PNR_CORES)
# $(call pnr_dir,WORK,KIND,TOP) is one of the flow's results, reports, logs or
# objects folders.
pnr_dir = $(abspath $(1))/$(2)/asap7/$(3)/$(PNR_VARIANT)

PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_FLOW = $(call pnr_flow,syn/config.mk,$(BUILD)/pnr,$(BUILD)/synth/$(TOP).v)
PNR_RESULTS = $(call pnr_dir,$(PNR_WORK),results,$(TOP))
PNR_REPORTS = $(call pnr_dir,$(PNR_WORK),reports,$(TOP))
PNR_LOGS = $(call pnr_dir,$(PNR_WORK),logs,$(TOP))
PNR_OBJECTS = $(call pnr_dir,$(PNR_WORK),objects,$(TOP))

# GUZHENG-LAT
LAT_PNR_WORK = $(abspath $(BUILD)/lat-pnr)
LAT_PNR_FLOW = $(call pnr_flow,syn/lat/config.mk,$(BUILD)/lat-pnr,$(BUILD)/lat-synth/$(LAT_TOP).v)
LAT_PNR_RESULTS = $(call pnr_dir,$(LAT_PNR_WORK),results,$(LAT_TOP))
LAT_PNR_REPORTS = $(call pnr_dir,$(LAT_PNR_WORK),reports,$(LAT_TOP))
LAT_PNR_LOGS = $(call pnr_dir,$(LAT_PNR_WORK),logs,$(LAT_TOP))
LAT_PNR_OBJECTS = $(call pnr_dir,$(LAT_PNR_WORK),objects,$(LAT_TOP))


# TRACE FUNNEL
FUNNEL_PNR_WORK = $(abspath $(BUILD)/funnel-pnr)
FUNNEL_PNR_FLOW = $(call pnr_flow,syn/funnel/config.mk,$(BUILD)/funnel-pnr,$(BUILD)/funnel-synth/$(FUNNEL_TOP).v)
FUNNEL_PNR_RESULTS = $(call pnr_dir,$(FUNNEL_PNR_WORK),results,$(FUNNEL_TOP))
FUNNEL_PNR_REPORTS = $(call pnr_dir,$(FUNNEL_PNR_WORK),reports,$(FUNNEL_TOP))
FUNNEL_PNR_LOGS = $(call pnr_dir,$(FUNNEL_PNR_WORK),logs,$(FUNNEL_TOP))
FUNNEL_PNR_OBJECTS = $(call pnr_dir,$(FUNNEL_PNR_WORK),objects,$(FUNNEL_TOP))
