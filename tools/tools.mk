# Team tool commands

SIM_DEFAULT := poppy
POPPY       := poppy
GATESYN     := gatesyn
TEAM_TOOLS  := $(POPPY) $(GATESYN)

# Simulator: $(call sim_run,FILE_LISTS,TOP,SEED,RANDOM_STATE_MODULE,PLUSARGS)
SIM_CACHE := $(BUILD)/sim-cache
define sim_run
$(POPPY) sim --cache $(SIM_CACHE) +incdir+rtl $(1) --top $(2) --seed $(3) \
  --two-state=random:$(3) --two-state-module $(4) $(5)
endef

# Elaboration check
ELAB_MACRO_FILES := $(wildcard rtl/macros/*.sv)
ELAB_MACROS      := $(shell sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' $(ELAB_MACRO_FILES) 2>/dev/null)

define elab_run
$(GATESYN) lint --top $(1) --rules chip --no-latches -I rtl \
  $(addprefix --ours ,$(ELAB_MACRO_FILES)) --empty-blackboxes $(addprefix --blackbox ,$(ELAB_MACROS)) \
  -f $(2)
endef

# Synthesis to ASAP7, slow corner, macros' Liberty last
ASAP7_LIB_DIR   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib.gz)) \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_MACRO_LIBS = $(foreach macro,$(ELAB_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_THREADS   ?= $(shell nproc)

define synth_run
SYNTH_TOP=$(1) SYNTH_FILE_LIST=$(2) SYNTH_SDC=$(3) SYNTH_OUT=$(4) SYNTH_THREADS=$(SYNTH_THREADS) \
SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
  $(GATESYN) tools/synth.tcl
endef

# Compile without running, to tell a build error from a failing test
sim_build_check = $(POPPY) sim --lint-only +incdir+rtl $(TB_LISTS) --top tb

# Layout, equivalence and gate-level simulation
include tools/pnr.mk
include tools/eqcheck.mk
include tools/gate.mk
