SYNTH_VERSION = gatesyn --version
SIM_VERSION = poppy --version

# ELABORATION CHECK
# Latches, combinational loops, undriven and multiply driven nets are refused.
# The macro models are read as trusted sources and kept as black boxes.
ELAB = gatesyn lint \
  --top $(TOP) \
  --rules chip \
  --no-latches \
  $(foreach macro,$(MACROS),--ours rtl/macros/$(macro).sv --blackbox $(macro)) \
  -f $(RTL_F)

# SYNTHESIS
SYNTH = tools/synth.sh $(BUILD)/synth \
  top=$(TOP) \
  filelist=$(RTL_F) \
  sdc=$(SDC) \
  libs="$(SLOW_LIBS) $(MACRO_LIBS)" \
  lefs="$(TECH_LEF) $(CELL_LEF) $(MACRO_LEFS)" \
  dont_use="$(DONT_USE)" \
  threads=$(JOBS)

# GUZHENG-LAT
LAT_ELAB = gatesyn lint \
  --top $(LAT_TOP) \
  --rules chip \
  --no-latches \
  $(foreach macro,$(LAT_MACROS),--ours rtl/macros/$(macro).sv --blackbox $(macro)) \
  -f $(LAT_RTL_F)

LAT_SYNTH = tools/synth.sh $(BUILD)/lat-synth \
  top=$(LAT_TOP) \
  filelist=$(LAT_RTL_F) \
  sdc=$(LAT_SDC) \
  libs="$(SLOW_LIBS) $(LAT_MACRO_LIBS)" \
  lefs="$(TECH_LEF) $(CELL_LEF) $(LAT_MACRO_LEFS)" \
  dont_use="$(DONT_USE)" \
  threads=$(JOBS)

# TRACE FUNNEL
FUNNEL_ELAB = gatesyn lint \
  --top $(FUNNEL_TOP) \
  --rules chip \
  --no-latches \
  $(foreach macro,$(FUNNEL_MACROS),--ours rtl/macros/$(macro).sv --blackbox $(macro)) \
  -f $(FUNNEL_RTL_F)

FUNNEL_SYNTH = tools/synth.sh $(BUILD)/funnel-synth \
  top=$(FUNNEL_TOP) \
  filelist=$(FUNNEL_RTL_F) \
  sdc=$(FUNNEL_SDC) \
  libs="$(SLOW_LIBS) $(FUNNEL_MACRO_LIBS)" \
  lefs="$(TECH_LEF) $(CELL_LEF) $(FUNNEL_MACRO_LEFS)" \
  dont_use="$(DONT_USE)" \
  threads=$(JOBS)

# SIMULATOR
# Templates for scripts/run_tests.py: one build (elaboration) per testbench,
# then one run per test.
export GZ_SIM_BUILD = poppy elab -f {filelist} --top {top}
export GZ_SIM_RUN = poppy sim -f {filelist} --top {top} --seed {seed}
export GZ_SIM_RANDOM = --two-state=random:{seed} --two-state-module {module}

include tools/pnr.mk
include tools/netlist.mk
