SHELL := bash
.SHELLFLAGS := -euo pipefail -c

TOP := gz_ela
RTL_F := rtl/gz_ela.f
RTL_SIM_F := rtl/gz_ela_sim.f
SDC := syn/gz_ela.sdc
BUILD := build
JOBS ?= $(shell nproc)
PYTHON ?= python3

LINT_TOPS ?= $(TOP)

# GUZHENG-LAT
LAT_TOP := gz_lat
LAT_RTL_F := rtl/lat/gz_lat.f
LAT_RTL_SIM_F := rtl/lat/gz_lat_sim.f
LAT_SDC := syn/lat/gz_lat.sdc
LAT_TESTS := dv/lat/tests/tests.txt
LAT_MACROS := fakeregfile_64x64 fakeregfile_128x64
LAT_MACRO_LIBS = $(foreach macro,$(LAT_MACROS),$(LIB_DIR)/$(macro).lib)
LAT_MACRO_LEFS = $(foreach macro,$(LAT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
# Extra runner options, for example TEST_ARGS="--only table"
TEST_ARGS ?=

# TRACE FUNNEL
FUNNEL_TOP := gz_funnel
FUNNEL_RTL_F := rtl/funnel/gz_funnel.f
FUNNEL_RTL_SIM_F := rtl/funnel/gz_funnel_sim.f
FUNNEL_SDC := syn/funnel/gz_funnel.sdc
FUNNEL_TESTS := dv/funnel/tests/tests.txt
FUNNEL_MACROS := fakeram7_2048x39
FUNNEL_MACRO_LIBS = $(foreach macro,$(FUNNEL_MACROS),$(LIB_DIR)/$(macro).lib)
FUNNEL_MACRO_LEFS = $(foreach macro,$(FUNNEL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

MACROS := \
  fakeregfile_64x64 \
  fakeregfile_128x64 \
  fakeram7_128x64 \
  fakeram_256x128 \
  fakeram_256x64 \
  fakeram7_2048x39

# PDK
# ASAP7 slow corner (SS), regular threshold cells, as in the layout flow.
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS := \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
TECH_LEF := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
CELL_LEF := $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
MACRO_LEFS := $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include tools/tools.mk

.PHONY: ci lint lint-verilator lint-slang test elab synth pnr versions clean coverage formal mutants
.PHONY: gatesim equiv equiv-synth equiv-routed
.PHONY: lat-lint lat-test lat-elab lat-synth lat-pnr lat-mutants lat-model lat-coverage lat-formal
.PHONY: funnel-lint funnel-test funnel-elab funnel-synth funnel-mutants funnel-coverage funnel-formal
.PHONY: funnel-pnr funnel-gatesim funnel-equiv funnel-equiv-synth funnel-equiv-routed

# gz_lat's proofs run first and alone, because their largest proof reached
# its limit beside other checks. The rest then run side by side, each target
# with its own build folder and its output kept together.
CI_JOBS ?= 3
CI_TARGETS := formal lint test elab coverage mutants \
  lat-lint lat-test lat-elab lat-coverage lat-mutants \
  funnel-lint funnel-test funnel-elab funnel-mutants funnel-coverage funnel-formal

ci:
	$(MAKE) lat-formal
	$(MAKE) -j$(CI_JOBS) --output-sync=target $(CI_TARGETS)

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@for top in $(LINT_TOPS); do \
	  echo "verilator lint: $$top"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_SIM_F) \
	    --top-module $$top 2>&1 | tee $(BUILD)/lint/verilator_$$top.log; \
	done

lint-slang:
	@mkdir -p $(BUILD)/lint
	@for top in $(LINT_TOPS); do \
	  echo "slang lint: $$top"; \
	  slang -Wextra -Werror -f rtl/lint/slang.f -f $(RTL_SIM_F) --top $$top \
	    2>&1 | tee $(BUILD)/lint/slang_$$top.log; \
	done

# TESTS
test:
	$(PYTHON) dv/model/run_selftest.py
	$(PYTHON) scripts/run_tests.py -j $(JOBS)

# MUTANTS
# Units whose own tests pass; only their rows of the mutant table run.
MUTANT_UNITS ?= common comp sweep match dict trace trans top regs

mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" -j $(JOBS)

# COVERAGE AND FORMAL
coverage:
	$(PYTHON) scripts/coverage.py -j $(JOBS)

formal:
	$(PYTHON) dv/formal/run_formal.py -j $(JOBS)

# ELABORATION CHECK
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB) 2>&1 | tee $(BUILD)/elab/elab.log

# SYNTHESIS
synth:
	$(SYNTH)

# PLACE AND ROUTE
# Every stage is redone from the synthesis netlist, and the old run is removed
# first so that the check reads only this run's reports.
pnr: synth
	rm -rf $(PNR_RESULTS) $(PNR_REPORTS) $(PNR_LOGS) $(PNR_OBJECTS)
	$(PNR_FLOW)
	$(PYTHON) scripts/check_pnr.py --results $(PNR_RESULTS) --reports $(PNR_REPORTS) \
	  --logs $(PNR_LOGS) --top $(TOP)

# NETLIST CHECKS
# Release checks of the netlists, not part of make ci. They read the netlist
# and stages of make synth. ROUTED_NETLIST names the router's final netlist;
# the stages help its proof only if it was made from the same synthesis run.
SYNTH_NETLIST := $(BUILD)/synth/$(TOP).v
ROUTED_NETLIST ?= $(BUILD)/pnr/results/asap7/$(TOP)/base/6_final.v
CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

# GATE_NETLIST=$(ROUTED_NETLIST) runs the same tests on the routed netlist.
GATE_NETLIST ?= $(SYNTH_NETLIST)

gatesim:
	$(PYTHON) scripts/gatesim.py --netlist $(GATE_NETLIST) --cells "$(CELL_MODELS)" \
	  --out $(BUILD)/gatesim

equiv: equiv-synth equiv-routed

equiv-synth:
	$(EQUIV_SYNTH)

equiv-routed:
	$(EQUIV_ROUTED)

# GUZHENG-LAT TARGETS
lat-lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(LAT_RTL_SIM_F) \
	  --top-module $(LAT_TOP) 2>&1 | tee $(BUILD)/lint/verilator_$(LAT_TOP).log
	slang -Wextra -Werror -f rtl/lint/slang.f -f $(LAT_RTL_SIM_F) --top $(LAT_TOP) \
	  2>&1 | tee $(BUILD)/lint/slang_$(LAT_TOP).log

lat-test:
	$(PYTHON) scripts/run_tests.py --tests $(LAT_TESTS) --build $(BUILD)/lat-test \
	  -j $(JOBS) $(TEST_ARGS)

lat-elab:
	@mkdir -p $(BUILD)/lat-elab
	$(LAT_ELAB) 2>&1 | tee $(BUILD)/lat-elab/elab.log

lat-synth:
	$(LAT_SYNTH)

# Each proof is sized for five minutes on one core and stopped after ten,
# which leaves room for a loaded machine.
lat-formal:
	$(PYTHON) dv/formal/run_formal.py --dir dv/lat/formal --build $(BUILD)/lat-formal \
	  --sby-timeout 600 -j $(JOBS)

lat-coverage:
	$(PYTHON) scripts/coverage.py --block lat --build $(BUILD)/lat-coverage -j $(JOBS)

# As make pnr, from gz_lat's own config.mk and constraints in syn/lat/.
lat-pnr: lat-synth
	rm -rf $(LAT_PNR_RESULTS) $(LAT_PNR_REPORTS) $(LAT_PNR_LOGS) $(LAT_PNR_OBJECTS)
	$(LAT_PNR_FLOW)
	$(PYTHON) scripts/check_pnr.py --results $(LAT_PNR_RESULTS) --reports $(LAT_PNR_REPORTS) \
	  --logs $(LAT_PNR_LOGS) --top $(LAT_TOP)

# Units whose own tests pass; only their rows of gz_lat's mutant table run.
LAT_MUTANT_UNITS ?= port table scan stats trig regs

lat-mutants:
	$(PYTHON) scripts/mutants.py --block lat run --units "$(LAT_MUTANT_UNITS)" -j $(JOBS)

# Murphi models of the outstanding table, not part of make ci. Each run has
# five minutes.
lat-model:
	@command -v rumur > /dev/null || { echo "lat-model: rumur not found (apt package rumur)" >&2; exit 1; }
	$(PYTHON) dv/lat/murphi/run_models.py --build $(BUILD)/model --limit 300

.PHONY: lat-gatesim lat-equiv lat-equiv-synth lat-equiv-routed

# Release checks of gz_lat's netlists, as for gz_ela and outside make ci.
# LAT_ROUTED_NETLIST names the router's final netlist. GATE_NETLIST, given on
# the command line, selects the netlist of lat-gatesim as it does for gatesim.
LAT_SYNTH_NETLIST := $(BUILD)/lat-synth/$(LAT_TOP).v
LAT_ROUTED_NETLIST ?= $(BUILD)/lat-pnr/results/asap7/$(LAT_TOP)/base/6_final.v
LAT_GATE_NETLIST := $(if $(filter command line environment%,$(origin GATE_NETLIST)),$(GATE_NETLIST),$(LAT_SYNTH_NETLIST))
LAT_GATE_TESTS := dv/lat/gate/tests.txt

lat-gatesim:
	$(PYTHON) scripts/gatesim.py --tests $(LAT_GATE_TESTS) --netlist $(LAT_GATE_NETLIST) \
	  --cells "$(CELL_MODELS)" --out $(BUILD)/lat-gatesim

lat-equiv: lat-equiv-synth lat-equiv-routed

lat-equiv-synth:
	$(LAT_EQUIV_SYNTH)

lat-equiv-routed:
	$(LAT_EQUIV_ROUTED)

# TRACE FUNNEL TARGETS
# Lint covers the default build and the small one (Inputs 3, Entries 1024).
funnel-lint:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(FUNNEL_RTL_SIM_F) \
	  --top-module $(FUNNEL_TOP) 2>&1 | tee $(BUILD)/lint/verilator_$(FUNNEL_TOP).log
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(FUNNEL_RTL_SIM_F) \
	  --top-module $(FUNNEL_TOP) -GInputs=3 -GEntries=1024 2>&1 \
	  | tee $(BUILD)/lint/verilator_$(FUNNEL_TOP)_small.log
	slang -Wextra -Werror -f rtl/lint/slang.f -f $(FUNNEL_RTL_SIM_F) --top $(FUNNEL_TOP) \
	  2>&1 | tee $(BUILD)/lint/slang_$(FUNNEL_TOP).log
	slang -Wextra -Werror -f rtl/lint/slang.f -f $(FUNNEL_RTL_SIM_F) --top $(FUNNEL_TOP) \
	  -G Inputs=3 -G Entries=1024 2>&1 | tee $(BUILD)/lint/slang_$(FUNNEL_TOP)_small.log

funnel-test:
	$(PYTHON) scripts/run_tests.py --tests $(FUNNEL_TESTS) --build $(BUILD)/funnel-test \
	  -j $(JOBS) $(TEST_ARGS)

funnel-elab:
	@mkdir -p $(BUILD)/funnel-elab
	$(FUNNEL_ELAB) 2>&1 | tee $(BUILD)/funnel-elab/elab.log

funnel-synth:
	$(FUNNEL_SYNTH)

# Units whose own tests pass; only their rows of the funnel's mutant table run.
FUNNEL_MUTANT_UNITS ?= in arb cti cap buf regs top

funnel-mutants:
	$(PYTHON) scripts/mutants.py --block funnel run --units "$(FUNNEL_MUTANT_UNITS)" -j $(JOBS)

funnel-coverage:
	$(PYTHON) scripts/coverage.py --block funnel --build $(BUILD)/funnel-coverage -j $(JOBS)

# As for gz_lat, each proof is sized for five minutes and stopped after ten.
funnel-formal:
	$(PYTHON) dv/formal/run_formal.py --dir dv/funnel/formal --build $(BUILD)/funnel-formal \
	  --sby-timeout 600 -j $(JOBS)

# As make pnr, from the funnel's own config.mk and constraints in syn/funnel/.
funnel-pnr: funnel-synth
	rm -rf $(FUNNEL_PNR_RESULTS) $(FUNNEL_PNR_REPORTS) $(FUNNEL_PNR_LOGS) $(FUNNEL_PNR_OBJECTS)
	$(FUNNEL_PNR_FLOW)
	$(PYTHON) scripts/check_pnr.py --results $(FUNNEL_PNR_RESULTS) --reports $(FUNNEL_PNR_REPORTS) \
	  --logs $(FUNNEL_PNR_LOGS) --top $(FUNNEL_TOP)

# Release checks of the funnel's netlists, as for the monitors and outside
# make ci.
FUNNEL_SYNTH_NETLIST := $(BUILD)/funnel-synth/$(FUNNEL_TOP).v
FUNNEL_ROUTED_NETLIST ?= $(BUILD)/funnel-pnr/results/asap7/$(FUNNEL_TOP)/base/6_final.v
FUNNEL_GATE_NETLIST := $(if $(filter command line environment%,$(origin GATE_NETLIST)),$(GATE_NETLIST),$(FUNNEL_SYNTH_NETLIST))
FUNNEL_GATE_TESTS := dv/funnel/gate/tests.txt

funnel-gatesim:
	$(PYTHON) scripts/gatesim.py --tests $(FUNNEL_GATE_TESTS) --netlist $(FUNNEL_GATE_NETLIST) \
	  --cells "$(CELL_MODELS)" --out $(BUILD)/funnel-gatesim

funnel-equiv: funnel-equiv-synth funnel-equiv-routed

funnel-equiv-synth:
	$(FUNNEL_EQUIV_SYNTH)

funnel-equiv-routed:
	$(FUNNEL_EQUIV_ROUTED)

versions:
	@verilator --version
	@slang --version
	@$(PYTHON) --version
	@$(SYNTH_VERSION)
	@$(SIM_VERSION)

clean:
	rm -rf $(BUILD)
