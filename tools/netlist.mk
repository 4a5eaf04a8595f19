# NETLIST CHECKS
# Release checks, outside make ci. The Makefile gives the netlist paths.

# EQUIVALENCE
# The stages of synthesis are hints for the routed netlist too. They serve
# only where the router started from the same synthesis run.
EQUIV_ARGS = \
  top=$(TOP) \
  filelist=$(RTL_F) \
  libs="$(SLOW_LIBS)" \
  macro_libs="$(MACRO_LIBS)" \
  stages=$(BUILD)/synth/stages \
  threads=$(JOBS) \
  budget=3600
EQUIV_SYNTH = tools/equiv.sh $(BUILD)/equiv/synth netlist=$(SYNTH_NETLIST) $(EQUIV_ARGS)
EQUIV_ROUTED = tools/equiv.sh $(BUILD)/equiv/routed netlist=$(ROUTED_NETLIST) $(EQUIV_ARGS)

# GATE-LEVEL SIMULATION
# Four states from unknown register values, with the cells' timing off.
export GZ_GATE_SIM = poppy sim -nospecify -f {filelist} --top {top} --seed {seed}

# GUZHENG-LAT
# Same proof, with gz_lat's file list, its two register-file macros and the
# stages of make lat-synth. A routed netlist of another synthesis run takes
# the stages of that run (LAT_EQUIV_STAGES).
LAT_EQUIV_STAGES ?= $(BUILD)/lat-synth/stages
LAT_EQUIV_ARGS = \
  top=$(LAT_TOP) \
  filelist=$(LAT_RTL_F) \
  libs="$(SLOW_LIBS)" \
  macro_libs="$(LAT_MACRO_LIBS)" \
  stages=$(LAT_EQUIV_STAGES) \
  threads=$(JOBS) \
  budget=3600
LAT_EQUIV_SYNTH = tools/equiv.sh $(BUILD)/lat-equiv/synth netlist=$(LAT_SYNTH_NETLIST) $(LAT_EQUIV_ARGS)
LAT_EQUIV_ROUTED = tools/equiv.sh $(BUILD)/lat-equiv/routed netlist=$(LAT_ROUTED_NETLIST) $(LAT_EQUIV_ARGS)

# TRACE FUNNEL
# Same proof, with the funnel's file list, its buffer macro and the stages of
# make funnel-synth (FUNNEL_EQUIV_STAGES for a routed netlist of another run).
FUNNEL_EQUIV_STAGES ?= $(BUILD)/funnel-synth/stages
FUNNEL_EQUIV_ARGS = \
  top=$(FUNNEL_TOP) \
  filelist=$(FUNNEL_RTL_F) \
  libs="$(SLOW_LIBS)" \
  macro_libs="$(FUNNEL_MACRO_LIBS)" \
  stages=$(FUNNEL_EQUIV_STAGES) \
  threads=$(JOBS) \
  budget=3600
FUNNEL_EQUIV_SYNTH = tools/equiv.sh $(BUILD)/funnel-equiv/synth netlist=$(FUNNEL_SYNTH_NETLIST) $(FUNNEL_EQUIV_ARGS)
FUNNEL_EQUIV_ROUTED = tools/equiv.sh $(BUILD)/funnel-equiv/routed netlist=$(FUNNEL_ROUTED_NETLIST) $(FUNNEL_EQUIV_ARGS)
