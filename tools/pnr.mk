# Unit synthesis and layout

LAYPNR      := laypnr
PNR_CONFIG  ?= syn/config.mk
PNR_DIR     := $(BUILD)/pnr
PNR_CORES   ?= 4
PNR_TIME    := /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

# $(call pnr_flow,UNIT): the flow's make for one unit
pnr_flow = env MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  DESIGN_NAME=$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)/flow)

# $(call pnr_synth,UNIT): the unit netlist, with the stages for the equivalence check
define pnr_synth
rm -rf $(PNR_DIR)/$(1)/synth && mkdir -p $(PNR_DIR)/$(1)/synth && \
$(PNR_TIME) $(call pnr_flow,$(1)) NUM_CORES=$(SYNTH_THREADS) YOSYS_EXE=$(GATESYN) \
  RESULTS_DIR=$(abspath $(PNR_DIR)/$(1)/synth) REPORTS_DIR=$(abspath $(PNR_DIR)/$(1)/synth) \
  LOG_DIR=$(abspath $(PNR_DIR)/$(1)/synth) SYNTH_GATESYN_STAGES=$(abspath $(PNR_DIR)/$(1)/synth/stages) \
  RUN_YOSYS_ARGS="--orfs -o $(abspath $(PNR_DIR)/$(1)/synth/$(1).v)" run-yosys
endef

# $(call pnr_layout,UNIT): place, route and report the unit netlist at both corners. The virtual
# clock of the port delays follows the clock tree, as it would at the neighbouring units.
define pnr_layout
rm -rf $(PNR_DIR)/$(1)/flow && \
$(PNR_TIME) $(call pnr_flow,$(1)) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
  PRE_FLOORPLAN_TCL=$(abspath tools/align_clocks.tcl) SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/$(1).v) finish
endef

# Where the flow leaves a unit's results, reports and logs
pnr_results = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/flow/reports/asap7/$(1)/base
pnr_logs    = $(PNR_DIR)/$(1)/flow/logs/asap7/$(1)/base
