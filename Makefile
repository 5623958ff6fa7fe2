# Drayton-IFU build and test

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
NPROC := $(shell nproc)

include tools/tools.mk

# File lists
TOP          := dif_ifu_top
RTL_LIST     := rtl/ifu.f
MACRO_LIST   := rtl/macros.f
TB_LISTS     := -f $(RTL_LIST) -f $(MACRO_LIST) -f dv/tb.f
# Test builds lower the useful-counter reset period, so that runs reach several resets
TEST_DEFINES := +define+DIF_U_RESET_PERIOD=1024
TB_TEST_LISTS := $(TB_LISTS) $(TEST_DEFINES)
FTQ_RTL_LIST ?= rtl/ftq_unit.f
FTQ_LISTS    := -f $(FTQ_RTL_LIST) -f $(MACRO_LIST) -f dv/ftq/ftq_tb.f
DECODE_LISTS := -f dv/decode/decode_tb.f
RAS_LISTS    := -f rtl/ras_unit.f -f dv/ras/ras_tb.f
ITTTRAIN_LISTS := -f dv/itttrain/itttrain_tb.f
ITTAGE_LISTS := -f rtl/ittage_unit.f -f $(MACRO_LIST) -f dv/ittage/ittage_tb.f
COMMIT_LISTS   := -f dv/itttrain/commit_tb.f
SC_LISTS     := -f rtl/sc_unit.f -f $(MACRO_LIST) -f dv/sc/sc_tb.f
L2BTB_LISTS    := -f rtl/l2_unit.f -f $(MACRO_LIST) -f dv/l2btb/l2btb_tb.f
LOOP_LISTS     := -f rtl/loop_unit.f -f dv/loop/loop_tb.f
UOPQ_LISTS     := -f dv/uopq/uopq_tb.f
UISSUE_LISTS   := -f dv/uissue/uissue_tb.f
PDCORRECT_LISTS := -f dv/pdcorrect/pdcorrect_tb.f
HANDOFF_LISTS  := -f dv/l2btb/handoff_tb.f
UCACHE_LISTS   := -f rtl/uop_cache_unit.f -f $(MACRO_LIST) -f dv/ucache/ucache_tb.f
UCFETCH_LISTS  := -f rtl/fetch.f -f $(MACRO_LIST) -f dv/ucache/ucache_fetch_tb.f
RAM_LISTS      := -f $(MACRO_LIST) -f dv/ram/ram_tb.f
UOPQ_SPEC_LISTS := -f dv/uopq_spec/uopq_spec_tb.f
UCACHE_SPEC_LISTS := -f rtl/uop_cache_unit.f -f $(MACRO_LIST) -f dv/ucache_spec/ucache_spec_tb.f
PREFETCH_SPEC_LISTS := -f dv/prefetch_spec/prefetch_spec_tb.f
CI_LIST      := dv/tests/ci_list.txt
SOURCES      := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Test selection
SIM          ?= $(SIM_DEFAULT)
TEST         ?=
SEED         ?= 1
FTQ_SEEDS    ?= 1 2 3
DECODE_SEEDS ?= 1 2
TEST_TIMEOUT ?= 900

KNOWN_LIST   := dv/tests/known_failures.txt

CI_RUNS    := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 "." $$2 }' $(CI_LIST) 2>/dev/null)
KNOWN_RUNS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 "." $$2 }' $(KNOWN_LIST) 2>/dev/null)
ifeq ($(TEST),)
TEST_RUNS := $(CI_RUNS) $(addprefix ftq_unit.,$(FTQ_SEEDS)) $(addprefix decode_unit.,$(DECODE_SEEDS)) \
             $(filter-out $(CI_RUNS),$(KNOWN_RUNS))
else
TEST_RUNS := $(TEST).$(SEED)
endif
TEST_DIR  := $(BUILD)/test/$(SIM)
TEST_LOGS := $(addprefix $(TEST_DIR)/,$(addsuffix .log,$(TEST_RUNS)))

.PHONY: help check-tools lint test coverage elab formal synth gate-test pnr pnr-report equiv run kernels mutants sim-check clean FORCE

help:
	@echo "make lint                      Verilator and slang on every shipped build"
	@echo "make test [TEST=name SEED=n]   CI test list, or one test [SIM=verilator]"
	@echo "make coverage                  line, branch and cover-point coverage of the tests"
	@echo "make elab                      design rule check of the whole design"
	@echo "make formal                    FTQ, history, return stack and loop tracker proofs"
	@echo "make run PROG=sw/prog [DUMP=ftq]"
	@echo "make run-tools                 check for the programs' compiler and ISA simulator"
	@echo "make kernels                   loop kernels against the micro-op cache targets"
	@echo "make mutants                   mutation table against its tests"
	@echo "make synth                     whole-design synthesis to ASAP7"
	@echo "make pnr [PNR_UNITS=...]       unit synthesis and layout at both corners, then the report"
	@echo "make pnr-report                the layout report from the runs in build/pnr"
	@echo "make equiv [PNR_UNITS=...]     equivalence of each unit's routed netlist to its RTL"
	@echo "make gate-test                 the netlist of make synth in the simulator, from X"

# Tools that CI expects on the machine image
CI_TOOLS := verilator slang python3 shuf timeout $(TEAM_TOOLS)

check-tools:
	@missing=0; \
	for tool in $(CI_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "tools: $$tool found"; \
	  else echo "tools: $$tool MISSING"; missing=1; fi; \
	done; \
	exit $$missing

# Lint

LINT_BUILDS    := ifu:dif_ifu_top predict:dif_predict fetch:dif_fetch deliver:dif_deliver \
                  ras_unit:dif_ras sc_unit:dif_sc sc_unit:dif_sc_train loop_unit:dif_loop_pred \
                  l2_unit:dif_btb_l2 uop_cache_unit:dif_uop_cache
VERILATOR_LINT := verilator --lint-only -Wall +incdir+rtl lint/verilator.vlt
SLANG_LINT     := slang -q +incdir+rtl -F lint/slang.f

lint:
	@mkdir -p $(BUILD)/lint
	@failed=0; \
	for build in $(LINT_BUILDS); do \
	  list=rtl/$${build%%:*}.f; top=$${build##*:}; \
	  log=$(BUILD)/lint/$$top.verilator.log; \
	  if $(VERILATOR_LINT) -f $$list -f $(MACRO_LIST) --top-module $$top > $$log 2>&1; then \
	    echo "lint: verilator $$top clean"; \
	  else \
	    echo "lint: verilator $$top FAILED"; sed -n '1,40p' $$log; failed=1; \
	  fi; \
	  log=$(BUILD)/lint/$$top.slang.log; \
	  if $(SLANG_LINT) -f $$list -f $(MACRO_LIST) --top $$top > $$log 2>&1 \
	     && ! grep -q -E '(warning|error):' $$log; then \
	    echo "lint: slang $$top clean"; \
	  else \
	    echo "lint: slang $$top FAILED"; sed -n '1,40p' $$log; failed=1; \
	  fi; \
	done; \
	exit $$failed

# Elaboration check

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) from $(RTL_LIST)"
	@if $(call elab_run,$(TOP),$(RTL_LIST)) > $(BUILD)/elab/$(TOP).log 2>&1; then \
	  echo "elab: $(TOP) clean"; \
	else \
	  sed -n '1,60p' $(BUILD)/elab/$(TOP).log; echo "elab: $(TOP) FAILED"; exit 1; \
	fi

# Simulation

# Split large functions, without which the C++ compile of the top-level bench takes over half an hour
VERILATOR_FLAGS := --binary --timing --assert -j $(NPROC) +incdir+rtl --output-split-cfuncs 2000 \
                   -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
VERILATOR_TB    := $(BUILD)/verilator/tb/Vtb
VERILATOR_RUN   := $(BUILD)/verilator/run/Vtb
VERILATOR_FTQ   := $(BUILD)/verilator/ftq/Vftq_tb
VERILATOR_DECODE := $(BUILD)/verilator/decode/Vdecode_tb
VERILATOR_RAS   := $(BUILD)/verilator/ras/Vras_tb
VERILATOR_ITTTRAIN := $(BUILD)/verilator/itttrain/Vitttrain_tb
VERILATOR_ITTAGE := $(BUILD)/verilator/ittage/Vittage_tb
VERILATOR_COMMIT := $(BUILD)/verilator/commit/Vitttrain_commit_tb
VERILATOR_SC    := $(BUILD)/verilator/sc/Vsc_tb
VERILATOR_L2BTB := $(BUILD)/verilator/l2btb/Vl2btb_tb
VERILATOR_LOOP  := $(BUILD)/verilator/loop/Vloop_tb
VERILATOR_UOPQ  := $(BUILD)/verilator/uopq/Vuopq_tb
VERILATOR_UISSUE := $(BUILD)/verilator/uissue/Vuissue_tb
VERILATOR_PDCORRECT := $(BUILD)/verilator/pdcorrect/Vpdcorrect_tb
VERILATOR_HANDOFF := $(BUILD)/verilator/handoff/Vhandoff_tb
VERILATOR_UCACHE := $(BUILD)/verilator/ucache/Vucache_tb
VERILATOR_UCFETCH := $(BUILD)/verilator/ucfetch/Vucache_fetch_tb
VERILATOR_RAM   := $(BUILD)/verilator/ram/Vram_tb
VERILATOR_UOPQ_SPEC := $(BUILD)/verilator/uopq_spec/Vuopq_spec_tb
VERILATOR_UCACHE_SPEC := $(BUILD)/verilator/ucache_spec/Vucache_spec_tb
VERILATOR_PREFETCH_SPEC := $(BUILD)/verilator/prefetch_spec/Vprefetch_spec_tb

$(VERILATOR_TB): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: testbench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(TB_TEST_LISTS) --top-module tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

# Programs run with the shipped useful-counter reset period
$(VERILATOR_RUN): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: testbench in Verilator with the shipped reset period"
	@verilator $(VERILATOR_FLAGS) $(TB_LISTS) --top-module tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_FTQ): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: FTQ bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(FTQ_LISTS) --top-module ftq_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_DECODE): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: decoder bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(DECODE_LISTS) --top-module decode_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_RAS): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: return stack bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(RAS_LISTS) --top-module ras_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_ITTTRAIN): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: ITTAGE training bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(ITTTRAIN_LISTS) --top-module itttrain_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_ITTAGE): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: ITTAGE bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(ITTAGE_LISTS) --top-module ittage_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_COMMIT): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: training commit bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(COMMIT_LISTS) --top-module itttrain_commit_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_SC): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: corrector bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(SC_LISTS) --top-module sc_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_L2BTB): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: L2 BTB bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(L2BTB_LISTS) --top-module l2btb_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_LOOP): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: loop predictor bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(LOOP_LISTS) --top-module loop_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_UOPQ): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: micro-op queue bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(UOPQ_LISTS) --top-module uopq_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_UISSUE): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: micro-op cache issue bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(UISSUE_LISTS) --top-module uissue_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_PDCORRECT): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: predecode correction bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(PDCORRECT_LISTS) --top-module pdcorrect_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_HANDOFF): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: training hand-off bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(HANDOFF_LISTS) --top-module handoff_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_UCACHE): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: micro-op cache bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(UCACHE_LISTS) --top-module ucache_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_UCFETCH): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: fetch side micro-op cache bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(UCFETCH_LISTS) --top-module ucache_fetch_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_RAM): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: RAM wrapper bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(RAM_LISTS) --top-module ram_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_UOPQ_SPEC): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: micro-op queue specification bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(UOPQ_SPEC_LISTS) --top-module uopq_spec_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_UCACHE_SPEC): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: micro-op cache specification bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(UCACHE_SPEC_LISTS) --top-module ucache_spec_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

$(VERILATOR_PREFETCH_SPEC): $(SOURCES)
	@mkdir -p $(@D)
	@echo "build: prefetcher specification bench in Verilator"
	@verilator $(VERILATOR_FLAGS) $(PREFETCH_SPEC_LISTS) --top-module prefetch_spec_tb \
	  -Mdir $(@D) -o $(@F) > $(@D).log 2>&1 || { tail -40 $(@D).log; exit 1; }

# $(call test_command,NAME,SEED)
ifeq ($(SIM),verilator)
UNIT_RUNS := ftq_unit.% decode_unit.% ras_unit.% itttrain_unit.% ittage_unit.% itttrain_commit.% \
             sc_unit.% l2btb_unit.% loop_unit.% handoff_unit.% uopq_unit.% uissue_unit.% ucache_unit.% \
             ucache_fetch.% pdcorrect_unit.% ram_unit.% ram_bounds.% uopq_spec.% ucache_spec.% \
             prefetch_spec.%
TEST_DEPS := $(if $(filter-out $(UNIT_RUNS),$(TEST_RUNS)),$(VERILATOR_TB)) \
  $(if $(filter ftq_unit.%,$(TEST_RUNS)),$(VERILATOR_FTQ)) \
  $(if $(filter decode_unit.%,$(TEST_RUNS)),$(VERILATOR_DECODE)) \
  $(if $(filter ras_unit.%,$(TEST_RUNS)),$(VERILATOR_RAS)) \
  $(if $(filter itttrain_unit.%,$(TEST_RUNS)),$(VERILATOR_ITTTRAIN)) \
  $(if $(filter ittage_unit.%,$(TEST_RUNS)),$(VERILATOR_ITTAGE)) \
  $(if $(filter itttrain_commit.%,$(TEST_RUNS)),$(VERILATOR_COMMIT)) \
  $(if $(filter sc_unit.%,$(TEST_RUNS)),$(VERILATOR_SC)) \
  $(if $(filter l2btb_unit.%,$(TEST_RUNS)),$(VERILATOR_L2BTB)) \
  $(if $(filter loop_unit.%,$(TEST_RUNS)),$(VERILATOR_LOOP)) \
  $(if $(filter uopq_unit.%,$(TEST_RUNS)),$(VERILATOR_UOPQ)) \
  $(if $(filter uissue_unit.%,$(TEST_RUNS)),$(VERILATOR_UISSUE)) \
  $(if $(filter pdcorrect_unit.%,$(TEST_RUNS)),$(VERILATOR_PDCORRECT)) \
  $(if $(filter handoff_unit.%,$(TEST_RUNS)),$(VERILATOR_HANDOFF)) \
  $(if $(filter ucache_unit.%,$(TEST_RUNS)),$(VERILATOR_UCACHE)) \
  $(if $(filter ucache_fetch.%,$(TEST_RUNS)),$(VERILATOR_UCFETCH)) \
  $(if $(filter ram_unit.% ram_bounds.%,$(TEST_RUNS)),$(VERILATOR_RAM)) \
  $(if $(filter uopq_spec.%,$(TEST_RUNS)),$(VERILATOR_UOPQ_SPEC)) \
  $(if $(filter ucache_spec.%,$(TEST_RUNS)),$(VERILATOR_UCACHE_SPEC)) \
  $(if $(filter prefetch_spec.%,$(TEST_RUNS)),$(VERILATOR_PREFETCH_SPEC))
test_command = $(if $(filter loop_unit,$(1)),$(VERILATOR_LOOP), \
  $(if $(filter uopq_unit,$(1)),$(VERILATOR_UOPQ), \
  $(if $(filter uissue_unit,$(1)),$(VERILATOR_UISSUE), \
  $(if $(filter pdcorrect_unit,$(1)),$(VERILATOR_PDCORRECT), \
  $(if $(filter ftq_unit,$(1)),$(VERILATOR_FTQ), \
  $(if $(filter decode_unit,$(1)),$(VERILATOR_DECODE), \
  $(if $(filter ras_unit,$(1)),$(VERILATOR_RAS), \
  $(if $(filter itttrain_unit,$(1)),$(VERILATOR_ITTTRAIN), \
  $(if $(filter ittage_unit,$(1)),$(VERILATOR_ITTAGE), \
  $(if $(filter itttrain_commit,$(1)),$(VERILATOR_COMMIT), \
  $(if $(filter sc_unit,$(1)),$(VERILATOR_SC), \
  $(if $(filter l2btb_unit,$(1)),$(VERILATOR_L2BTB), \
  $(if $(filter handoff_unit,$(1)),$(VERILATOR_HANDOFF), \
  $(if $(filter ucache_unit,$(1)),$(VERILATOR_UCACHE), \
  $(if $(filter ucache_fetch,$(1)),$(VERILATOR_UCFETCH), \
  $(if $(filter ram_unit ram_bounds,$(1)),$(VERILATOR_RAM), \
  $(if $(filter uopq_spec,$(1)),$(VERILATOR_UOPQ_SPEC), \
  $(if $(filter ucache_spec,$(1)),$(VERILATOR_UCACHE_SPEC), \
  $(if $(filter prefetch_spec,$(1)),$(VERILATOR_PREFETCH_SPEC),$(VERILATOR_TB)))))))))))))))))))) \
  +TEST=$(1) +SEED=$(2) +verilator+seed+$(2) +verilator+rand+reset+2 +verilator+error+limit+1000 \
  $(if $(COVERAGE_DATA),+verilator+coverage+file+$(TEST_DIR)/$(1).$(2).dat)
else
TEST_DEPS :=
test_command = $(if $(filter loop_unit,$(1)), \
  $(call sim_run,$(LOOP_LISTS),loop_tb,$(2),dif_loop_pred,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter uopq_unit,$(1)), \
  $(call sim_run,$(UOPQ_LISTS),uopq_tb,$(2),dif_uop_queue,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter uissue_unit,$(1)), \
  $(call sim_run,$(UISSUE_LISTS),uissue_tb,$(2),dif_uop_issue,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter pdcorrect_unit,$(1)), \
  $(call sim_run,$(PDCORRECT_LISTS),pdcorrect_tb,$(2),dif_pd_correct,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ftq_unit,$(1)), \
  $(call sim_run,$(FTQ_LISTS),ftq_tb,$(2),dif_ftq,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter decode_unit,$(1)), \
  $(call sim_run,$(DECODE_LISTS),decode_tb,$(2),dif_decoder,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ras_unit,$(1)), \
  $(call sim_run,$(RAS_LISTS),ras_tb,$(2),dif_ras,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter itttrain_unit,$(1)), \
  $(call sim_run,$(ITTTRAIN_LISTS),itttrain_tb,$(2),dif_ittage_train,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ittage_unit,$(1)), \
  $(call sim_run,$(ITTAGE_LISTS),ittage_tb,$(2),dif_ittage,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter itttrain_commit,$(1)), \
  $(call sim_run,$(COMMIT_LISTS),itttrain_commit_tb,$(2),dif_bpu_train,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter sc_unit,$(1)), \
  $(call sim_run,$(SC_LISTS),sc_tb,$(2),dif_sc_train,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter l2btb_unit,$(1)), \
  $(call sim_run,$(L2BTB_LISTS),l2btb_tb,$(2),dif_btb_l2,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter handoff_unit,$(1)), \
  $(call sim_run,$(HANDOFF_LISTS),handoff_tb,$(2),dif_bpu_train,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ucache_unit,$(1)), \
  $(call sim_run,$(UCACHE_LISTS),ucache_tb,$(2),dif_uop_cache,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ucache_fetch,$(1)), \
  $(call sim_run,$(UCFETCH_LISTS),ucache_fetch_tb,$(2),dif_fetch,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ram_unit ram_bounds,$(1)), \
  $(call sim_run,$(RAM_LISTS),ram_tb,$(2),dif_ram_1r1w,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter uopq_spec,$(1)), \
  $(call sim_run,$(UOPQ_SPEC_LISTS),uopq_spec_tb,$(2),dif_uop_queue,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter ucache_spec,$(1)), \
  $(call sim_run,$(UCACHE_SPEC_LISTS),ucache_spec_tb,$(2),dif_uop_cache,+TEST=$(1) +SEED=$(2)), \
  $(if $(filter prefetch_spec,$(1)), \
  $(call sim_run,$(PREFETCH_SPEC_LISTS),prefetch_spec_tb,$(2),dif_prefetch,+TEST=$(1) +SEED=$(2)), \
  $(call sim_run,$(TB_TEST_LISTS),tb,$(2),$(TOP),+TEST=$(1) +SEED=$(2)))))))))))))))))))))
endif

# A run passes only if the simulator exits cleanly, the bench reports a pass
# and no assertion reported an error. Verilator goes on after an $$error under
# its error limit and may still exit 0.
$(TEST_DIR)/%.log: FORCE $(TEST_DEPS)
	@mkdir -p $(@D)
	@name=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); start=$$(date +%s); \
	echo "test: $$name seed $$seed started"; \
	status=0; timeout $(TEST_TIMEOUT) $(call test_command,$(basename $*),$(patsubst .%,%,$(suffix $*))) \
	  > $@ 2>&1 || status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED $$name seed $$seed" $@ && ! grep -q "TEST FAILED" $@ \
	   && ! grep -q -E '%Error|Assertion failed' $@; then \
	  echo PASS > $(@:.log=.result); echo "test: $$name seed $$seed PASSED ($${elapsed} s)"; \
	else \
	  echo FAIL > $(@:.log=.result); \
	  echo "test: $$name seed $$seed FAILED ($${elapsed} s, exit $$status, log $@)"; \
	  grep -m 5 -E 'Error|error|FAILED|Assertion|fatal' $@ | sed 's/^/  /' || true; \
	fi

# A run of ram_bounds passes only if the wrappers' assertions report exactly the accesses past
# the end that the bench announces, and nothing else. The simulator exits 1 after them.
$(TEST_DIR)/ram_bounds.%.log: FORCE $(TEST_DEPS)
	@mkdir -p $(@D)
	@seed=$*; start=$$(date +%s); \
	echo "test: ram_bounds seed $$seed started"; \
	status=0; timeout $(TEST_TIMEOUT) $(call test_command,ram_bounds,$*) > $@ 2>&1 || status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -le 1 ] && grep -q "^TEST PASSED ram_bounds seed $$seed " $@ \
	   && awk 'NR == FNR { if (/^bounds: expect an assertion in /) { want[$$6]++; cases++ } next } \
	        /^ERROR|%Error/ { hit = 0; for (path in want) if (index($$0, path ".")) { got[path]++; hit = 1 } \
	                            if (!hit) stray++ } \
	        END { bad = stray > 0 || cases == 0; for (path in want) if (got[path] != want[path]) bad = 1; exit bad }' $@ $@; then \
	  echo PASS > $(@:.log=.result); echo "test: ram_bounds seed $$seed PASSED ($${elapsed} s)"; \
	else \
	  echo FAIL > $(@:.log=.result); \
	  echo "test: ram_bounds seed $$seed FAILED ($${elapsed} s, exit $$status, log $@)"; \
	  grep -m 8 -E '^bounds|Error|ERROR|FAILED|fatal' $@ | sed 's/^/  /' || true; \
	fi

# Runs in the known-failure list are reported apart and do not fail the target
test: $(TEST_LOGS)
	@passed=0; failed=0; known=0; \
	for run in $(TEST_RUNS); do \
	  if [ "$$(cat $(TEST_DIR)/$$run.result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    case " $(KNOWN_RUNS) " in *" $$run "*) echo "known failure now passes: $${run/./ seed }";; esac; \
	  else \
	    case " $(KNOWN_RUNS) " in \
	      *" $$run "*) known=$$((known + 1)); echo "known failure: $${run/./ seed }";; \
	      *) failed=$$((failed + 1)); echo "failed: $${run/./ seed }";; \
	    esac; \
	  fi; \
	done; \
	for run in $(PROGRAM_RUNS); do \
	  if [ "$$(cat $(TEST_DIR)/program.$$run.result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "failed: program $$run"; \
	  fi; \
	done; \
	echo "test: $$known known failures, listed with their reasons in $(KNOWN_LIST)"; \
	if [ -z "$(TEST)" ] && [ $(words $(CI_RUNS)) -eq 0 ]; then \
	  echo "test: $(CI_LIST) lists no tests"; failed=$$((failed + 1)); fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Coverage

COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_RUNS  := $(COVERAGE_DIR)/test/verilator
COVERAGE_FLAGS := --coverage-line --coverage-user

# Failing runs still print the summary but fail the target, and only passing runs are merged
coverage:
	@rm -rf $(COVERAGE_RUNS) $(COVERAGE_DIR)/annotated
	@echo "coverage: running the test list in Verilator with coverage"
	@status=0; \
	$(MAKE) --no-print-directory -j$(NPROC) test SIM=verilator TEST= BUILD=$(COVERAGE_DIR) \
	  VERILATOR_FLAGS="$(VERILATOR_FLAGS) $(COVERAGE_FLAGS)" COVERAGE_DATA=1 || status=1; \
	data=$$(for result in $(COVERAGE_RUNS)/*.result; do \
	  if [ "$$(cat $$result)" = PASS ]; then echo $${result%.result}.dat; fi; done); \
	echo "coverage: merging $$(echo $$data | wc -w) passing runs"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data > $(COVERAGE_DIR)/merge.log; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/annotate.log; \
	python3 scripts/coverage_summary.py --data $(COVERAGE_DIR)/merged.dat \
	  --exclusions lint/coverage_exclusions.txt --cover-points dv/tests/cover_points.txt \
	  --runs $(COVERAGE_RUNS) --file-list $(RTL_LIST) --report $(COVERAGE_DIR)/report.txt || status=1; \
	echo "coverage: annotated sources in $(COVERAGE_DIR)/annotated"; \
	exit $$status

# Compile the top-level bench without running it
sim-check:
	@mkdir -p $(BUILD)/sim-check
	@$(sim_build_check) > $(BUILD)/sim-check/tb.log 2>&1 || { tail -20 $(BUILD)/sim-check/tb.log; exit 1; }

FORCE:

# Programs on the correct path

PROG       ?=
ifneq ($(filter run,$(MAKECMDGOALS)),)
ifeq ($(PROG),)
$(error set PROG=sw/<program> for make run)
endif
endif
RISCV_CC   := riscv64-unknown-elf-gcc
SW_CFLAGS  := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -g -Wall -Werror \
              --specs=picolibc.specs -nostartfiles -Wl,--no-relax -Wl,--no-warn-rwx-segments -T sw/link.ld
QEMU       := qemu-system-riscv64
QEMU_FLAGS := -M virt -smp 1 -m 64M -bios none -display none -serial null -monitor none \
              -accel tcg,one-insn-per-tb=on -d exec,nochain
RUN_DIR    := $(BUILD)/run/$(basename $(notdir $(PROG)))

# Debian packages of the programs' tools, as command:package
RUN_TOOLS := $(RISCV_CC):gcc-riscv64-unknown-elf \
             riscv64-unknown-elf-objcopy:binutils-riscv64-unknown-elf \
             riscv64-unknown-elf-nm:binutils-riscv64-unknown-elf \
             $(QEMU):qemu-system-riscv
RUN_LIBC  := picolibc-riscv64-unknown-elf

.PHONY: run-tools
run-tools:
	@missing=""; \
	for tool in $(RUN_TOOLS); do \
	  command -v $${tool%%:*} > /dev/null || missing="$$missing $${tool##*:}"; \
	done; \
	if ! command -v $(RISCV_CC) > /dev/null \
	   || [ "$$($(RISCV_CC) -print-file-name=picolibc.specs)" = picolibc.specs ]; then \
	  missing="$$missing $(RUN_LIBC)"; \
	fi; \
	if [ -n "$$missing" ]; then \
	  echo "run: the programs' compiler, C library or ISA simulator is missing"; \
	  echo "run: install them with: apt-get install$$(echo $$missing | tr ' ' '\n' | sort -u | sed 's/^/ /' | tr -d '\n')"; \
	  exit 1; \
	fi; \
	echo "run: compiler, C library and ISA simulator found"

$(RUN_DIR)/prog.elf: $(PROG) sw/crt0.S sw/link.ld | run-tools
	@mkdir -p $(@D)
	@echo "run: compiling $(PROG)"
	@$(RISCV_CC) $(SW_CFLAGS) sw/crt0.S $(PROG) -o $@

$(RUN_DIR)/trace.txt: $(RUN_DIR)/prog.elf scripts/commit_trace.py | run-tools
	@echo "run: committed path from the ISA simulator"
	@riscv64-unknown-elf-objcopy -O verilog --verilog-data-width=1 $< $(@D)/prog.vhx
	@timeout 300 $(QEMU) $(QEMU_FLAGS) -D $(@D)/qemu.log -kernel $< \
	  || { echo "run: $(PROG) did not exit cleanly in the ISA simulator"; exit 1; }
	@python3 scripts/commit_trace.py --elf $< --hex $(@D)/prog.vhx --log $(@D)/qemu.log \
	  --image $(@D)/image.hex --trace $@ \
	  --finish $$(riscv64-unknown-elf-nm $< | awk '$$3 == "finish" { print $$1 }')

# Replay in the chosen simulator; RUN_COVERAGE names a coverage file for Verilator
RUN_ARGS := +TEST=replay +IMAGE=$(RUN_DIR)/image.hex +TRACE=$(RUN_DIR)/trace.txt +SEED=$(SEED) \
            $(if $(DUMP),+DUMP=$(DUMP))
ifeq ($(SIM),verilator)
RUN_DEPS   := $(VERILATOR_RUN)
run_replay := $(VERILATOR_RUN) $(RUN_ARGS) +verilator+seed+$(SEED) \
              $(if $(RUN_COVERAGE),+verilator+coverage+file+$(RUN_COVERAGE))
else
RUN_DEPS   :=
run_replay := $(call sim_run,$(TB_LISTS),tb,$(SEED),$(TOP),$(RUN_ARGS))
endif

run: $(RUN_DIR)/trace.txt $(RUN_DEPS)
	@echo "run: replaying $(PROG)"
	@status=0; $(run_replay) 2>&1 | tee $(RUN_DIR)/sim.log || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q '^TEST PASSED' $(RUN_DIR)/sim.log; then \
	  echo "run: the replay of $(PROG) did not pass"; exit 1; \
	fi

# Loop kernels against the micro-op cache targets. The rate target holds for kernels whose
# committed blocks average eight micro-ops or more, because commit takes one block per cycle.
KERNELS       ?= $(sort $(wildcard sw/loop_*.c sw/loop_*.S))
KERNEL_HIT    := 85
KERNEL_RATE   := 8

kernels:
	@failed=0; runs=""; \
	for prog in $(KERNELS); do \
	  name=$$(basename $${prog%.*}); log=$(BUILD)/run/$$name/sim.log; \
	  echo "kernels: running $$prog"; \
	  if ! $(MAKE) --no-print-directory run PROG=$$prog SIM=$(SIM) > $(BUILD)/kernels.$$name.log 2>&1; then \
	    echo "kernels: $$name FAILED, see $(BUILD)/kernels.$$name.log"; failed=1; continue; \
	  fi; \
	  hit=$$(sed -n 's/^stats: micro-op cache hit rate \([0-9.]*\)% of .*/\1/p' $$log); \
	  blocks=$$(sed -n 's/^stats: micro-op cache hit rate .* of \([0-9]*\) committed blocks, \([0-9]*\) from .*/\2 of \1 committed blocks/p' $$log); \
	  tag=$$(sed -n 's/^stats: micro-op cache \([0-9]*\) lookups, \([0-9]*\) tag hits (\([0-9.]*\)%.*/\3% (\2 of \1 lookups)/p' $$log); \
	  rate=$$(sed -n 's/^stats: micro-ops per cycle from the micro-op cache \([0-9.]*\) .*/\1/p' $$log); \
	  decode=$$(sed -n 's/^stats: micro-ops per cycle from decode \([0-9.]*\) .*/\1/p' $$log); \
	  block=$$(sed -n 's/^stats: \([0-9.]*\) correct-path micro-ops per committed block.*/\1/p' $$log); \
	  if [ -z "$$hit" ] || [ -z "$$blocks" ] || [ -z "$$tag" ] || [ -z "$$rate" ] || [ -z "$$decode" ] \
	     || [ -z "$$block" ]; then \
	    echo "kernels: $$name printed no micro-op cache figures"; failed=1; continue; \
	  fi; \
	  verdict=met; \
	  awk -v h=$$hit 'BEGIN { exit !(h >= $(KERNEL_HIT)) }' || verdict=missed; \
	  if awk -v b=$$block 'BEGIN { exit !(b >= $(KERNEL_RATE)) }'; then \
	    awk -v r=$$rate 'BEGIN { exit !(r >= $(KERNEL_RATE)) }' || verdict=missed; \
	    scope="target $(KERNEL_RATE)"; \
	  else \
	    scope="no target, blocks average below $(KERNEL_RATE)"; \
	  fi; \
	  echo "kernels: $$name $$block micro-ops per block, hit rate $$hit% ($$blocks, target"\
	    "$(KERNEL_HIT)%), tag hit rate $$tag, $$rate per cycle from the micro-op cache"\
	    "($$scope), $$decode from decode: $$verdict"; \
	  [ $$verdict = met ] || failed=1; \
	  runs="$$runs $$name=$$log"; \
	done; \
	if [ -n "$$runs" ]; then python3 scripts/uc_causes.py $$runs || failed=1; fi; \
	exit $$failed

# One short program goes through make run with the test list
TEST_PROGRAMS := sw/rvc_split.S
PROGRAM_RUNS  := $(if $(TEST),,$(basename $(notdir $(TEST_PROGRAMS))))
PROGRAM_LOGS  := $(PROGRAM_RUNS:%=$(TEST_DIR)/program.%.log)

test: $(PROGRAM_LOGS)

$(PROGRAM_LOGS): $(TEST_DIR)/program.%.log: FORCE $(if $(filter verilator,$(SIM)),$(VERILATOR_RUN))
	@mkdir -p $(@D)
	@echo "test: program $* started"; start=$$(date +%s); \
	status=0; timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory run SIM=$(SIM) SEED=1 \
	  PROG=$(filter %/$*.S %/$*.c,$(TEST_PROGRAMS)) \
	  $(if $(COVERAGE_DATA),RUN_COVERAGE=$(abspath $(@:.log=.dat))) > $@ 2>&1 || status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ]; then \
	  echo PASS > $(@:.log=.result); echo "test: program $* PASSED ($${elapsed} s)"; \
	else \
	  echo FAIL > $(@:.log=.result); \
	  echo "test: program $* FAILED ($${elapsed} s, exit $$status, log $@)"; \
	  tail -n 5 $@ | sed 's/^/  /'; \
	fi

# Formal proofs

FORMAL_DIR         := $(BUILD)/formal
FORMAL_TASKS       ?= prove induct cover prove4
HIST_FORMAL_TASKS  ?= induct cover
RAS_FORMAL_TASKS   ?= induct cover
LOOP_FORMAL_TASKS  ?= induct cover
FORMAL_RUNS        := $(addprefix ftq:,$(FORMAL_TASKS)) $(addprefix hist:,$(HIST_FORMAL_TASKS)) \
                      $(addprefix ras:,$(RAS_FORMAL_TASKS)) $(addprefix loop:,$(LOOP_FORMAL_TASKS))
HIST_FORMAL_BITS   := $(shell sed -n '/ifdef DIF_HIST_FORMAL/,/else/ s/.*GHIST_BITS = \([0-9]*\);/\1/p' rtl/dif_pkg.sv)
RAS_FORMAL_SIZES   := $(shell sed -n '/ifdef DIF_RAS_FORMAL/,/else/ s/.*RAS_[A-Z_]* = \([0-9]*\);/\1/p' rtl/dif_pkg.sv)
RAS_FORMAL_SIZE    := stack of $(word 1,$(RAS_FORMAL_SIZES)), $(word 2,$(RAS_FORMAL_SIZES)) in flight, \
                      $(word 3,$(RAS_FORMAL_SIZES))-bit sequence numbers

# Run every task, and fail unless each one reports PASS
formal:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; task=$${run##*:}; \
	  work=$(FORMAL_DIR)/$${proof}_$$task; start=$$(date +%s); \
	  echo "formal: $$proof $$task started"; \
	  sby -f --prefix $(FORMAL_DIR)/$$proof dv/formal/$$proof.sby $$task > $$work.log 2>&1 || true; \
	  status=$$(awk '{ print $$1 }' $$work/status 2>/dev/null || true); status=$${status:-ERROR}; \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$work/config.sby 2>/dev/null || true); \
	  engine=$$(awk '/^\[engines\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print; exit }' $$work/config.sby 2>/dev/null || true); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$work/config.sby 2>/dev/null || true); \
	  case "$$engine" in "abc pdr") depth=unbounded ;; *) depth=$${depth:-20} ;; esac; \
	  if [ $$proof = ftq ]; then \
	    size=$$(sed -n 's/.*DIF_FTQ_ENTRIES=\([0-9]*\).*/\1/p' $$work/config.sby 2>/dev/null || true); \
	    size="$${size:-$$(sed -n 's/.*FTQ_ENTRIES = \([0-9]*\);/\1/p' rtl/dif_pkg.sv)} entries"; \
	  elif [ $$proof = ras ]; then \
	    size="$(RAS_FORMAL_SIZE)"; \
	  elif [ $$proof = loop ]; then \
	    size="shipped size, 64 entries and 4 trackers"; \
	  else \
	    size="$(HIST_FORMAL_BITS)-bit history buffer"; \
	  fi; \
	  echo "formal: $$proof $$task $$status in $$(( $$(date +%s) - start )) s (mode $$mode, $$engine, depth $$depth, $$size)"; \
	  if [ "$$status" != PASS ]; then \
	    failed=1; grep -h -E 'failed assertion|ERROR|counterexample|Error' $$work/logfile.txt $$work.log 2>/dev/null | head -8 | sed 's/^/  /' || true; \
	  fi; \
	done; \
	exit $$failed

# Mutation testing

MUTANT_TABLE ?= dv/mutants.tsv
MUTANT_JOBS  ?= $(shell echo $$(( $(NPROC) / 2 > 0 ? $(NPROC) / 2 : 1 )))

mutants:
	@python3 scripts/mutants_run.py $(MUTANT_TABLE) $(BUILD)/mutants $(MUTANT_JOBS)

# Synthesis

SDC := syn/constraints.sdc

synth:
	@mkdir -p $(BUILD)/synth
	@$(call synth_run,$(TOP),$(RTL_LIST),$(SDC),$(BUILD)/synth) 2>&1 | tee $(BUILD)/synth/$(TOP).log

# Unit layout

# Leaf units of prediction, fetch, delivery and the top. dif_predict, dif_fetch, dif_deliver and the
# top only connect their units, and dif_predict_trace holds wiring only, so none of them is laid out.
PNR_UNITS ?= dif_bimodal dif_bpu dif_bpu_train dif_btb_l1 dif_btb_l2 dif_ftq dif_hist dif_ittage \
             dif_ittage_train dif_l0_btb dif_loop_pred dif_ras dif_sc dif_sc_train dif_tage dif_tage_train \
             dif_fetch_control dif_icache dif_icache_fill dif_itlb dif_prefetch dif_uop_cache \
             dif_aligner dif_decode dif_ibuf dif_predecode dif_uop_fill dif_uop_issue dif_uop_queue \
             dif_path_merge dif_ckpt_keep dif_sweep_limit dif_side_join
# Units laid out at once, each with PNR_CORES threads
PNR_JOBS  ?= 1

# Lay out the units, prove their routed netlists, then run the whole-design netlist from X
pnr:
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	echo "pnr: units laid out in $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory equiv || status=1; \
	$(MAKE) --no-print-directory synth > /dev/null && $(MAKE) --no-print-directory gate-test || status=1; \
	python3 scripts/pnr_report.py --pnr-dir $(PNR_DIR) $(PNR_UNITS) || status=1; \
	echo "pnr: whole flow in $$(( $$(date +%s) - start )) s"; \
	exit $$status

pnr-unit-%:
	@echo "pnr: $* synthesis"
	@mkdir -p $(PNR_DIR)/$*
	@($(call pnr_synth,$*)) > $(PNR_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/synth.log; echo "pnr: $* synthesis FAILED"; exit 1; }
	@echo "pnr: $* layout"
	@($(call pnr_layout,$*)) > $(PNR_DIR)/$*/layout.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/layout.log; echo "pnr: $* layout FAILED"; exit 1; }
	@echo "pnr: $* done"

pnr-report:
	@python3 scripts/pnr_report.py --pnr-dir $(PNR_DIR) $(PNR_UNITS)

# Equivalence of the layout

EQUIV_RESULTS := $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/equiv/result)

# A unit whose proof fails or cannot run still writes its result, so every unit is tried
$(EQUIV_RESULTS): $(PNR_DIR)/%/equiv/result: FORCE
	@( $(call equiv_run,$*) ) || true

equiv: $(EQUIV_RESULTS)
	@if [ -z "$(strip $(PNR_UNITS))" ]; then echo "equiv: PNR_UNITS names no unit"; exit 1; fi; \
	failed=0; \
	printf '%-18s %8s %7s %8s  %s\n' Unit Cells Macros Seconds Result; \
	for unit in $(PNR_UNITS); do \
	  result=$(PNR_DIR)/$$unit/equiv/result; \
	  verdict=FAIL; cells=-; macros=-; seconds=-; reason="no result"; \
	  [ -s $$result ] && read -r verdict cells macros seconds reason < $$result; \
	  if [ "$$verdict" = PASS ]; then reason=equivalent; else failed=$$((failed + 1)); fi; \
	  printf '%-18s %8s %7s %8s  %s\n' $$unit $$cells $$macros $$seconds "$$reason"; \
	done; \
	echo "equiv: $$(( $(words $(PNR_UNITS)) - failed )) of $(words $(PNR_UNITS)) units equivalent"; \
	[ $$failed -eq 0 ]
# Gate-level test

GATE_DIR         := $(BUILD)/gate
GATE_NETLIST     := $(BUILD)/synth/$(TOP).v
GATE_TEST        ?= ftq_flush_storm
GATE_SEED        ?= 1
GATE_CYCLES      ?= 6000
GATE_TIMEOUT     ?= 3600
ASAP7_CELL_DIR   ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
GATE_CELL_MODELS  = $(foreach group,$(GATE_CELL_GROUPS),$(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_$(group)_RVT_TT_*.v)) \
                    $(wildcard $(ASAP7_CELL_DIR)/empty.v)
GATE_LISTS       := rtl/dif_pkg.sv -f $(MACRO_LIST) $(GATE_NETLIST)

# $(call gate_step,NAME,COMMAND,FIRST_LINE,PASS_LINE): run one bench into $(GATE_DIR)/NAME.log.
# The build ends where the bench prints FIRST_LINE, which it does at time zero.
define gate_step
log=$(GATE_DIR)/$(1).log; start=$$(date +%s); status=0; \
echo "gate-test: $(1) started, log $$log"; \
timeout $(GATE_TIMEOUT) $(2) 2>&1 | tee $$log | { \
  built=0; \
  while IFS= read -r line; do \
    case "$$line" in \
      *"$(3)"*) built=1; echo "gate-test: $(1) built in $$(( $$(date +%s) - start )) s" ;; \
      "["*|"TEST "*|ERROR*) echo "  $$line" ;; \
    esac; \
  done; \
  [ $$built = 1 ] || echo "gate-test: $(1) printed no first line"; \
} || status=$$?; \
elapsed=$$(( $$(date +%s) - start )); \
if [ $$status -eq 124 ]; then \
  echo "gate-test: $(1) FAILED, not finished in $(GATE_TIMEOUT) s"; failed=1; \
elif [ $$status -eq 0 ] && grep -q "^$(4)" $$log && ! grep -q -E '^ERROR|TEST FAILED|FATAL|Assertion failed' $$log; then \
  echo "gate-test: $(1) PASSED in $$elapsed s"; \
else \
  echo "gate-test: $(1) FAILED in $$elapsed s (exit $$status)"; failed=1; \
  grep -m 5 -E 'error:|FATAL' $$log | sed 's/^/  /' || true; \
fi
endef

# The netlist is never built here, so that a missing or stale one fails the target
gate-test:
	@mkdir -p $(GATE_DIR)
	@if [ ! -s $(GATE_NETLIST) ]; then \
	  echo "gate-test: no netlist in $(GATE_NETLIST), run make synth first"; exit 1; fi
	@newer=$$(find rtl \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) -newer $(GATE_NETLIST) | head -n 3 | paste -s -d ' '); \
	if [ -n "$$newer" ]; then \
	  echo "gate-test: $$newer changed after $(GATE_NETLIST) was written, run make synth first"; exit 1; fi
	@if [ $(words $(GATE_CELL_MODELS)) -ne $(words $(GATE_CELL_GROUPS) empty) ]; then \
	  echo "gate-test: ASAP7 cell models not found in $(ASAP7_CELL_DIR)"; exit 1; fi
	@echo "gate-test: $(GATE_NETLIST) with $$(grep -c -E '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' $(GATE_NETLIST)) cells" \
	  "and $$(grep -c -E '^ +fake(ram|regfile)[0-9a-z_]+ ' $(GATE_NETLIST)) macros"
	@failed=0; \
	$(call gate_step,xstart,$(call gate_sim,$(GATE_LISTS) dv/gate/xstart_tb.sv,xstart_tb,$(GATE_SEED),+SEED=$(GATE_SEED) +CYCLES=$(GATE_CYCLES),$(GATE_CELL_MODELS)),xstart: reset for,TEST PASSED xstart seed $(GATE_SEED)); \
	$(call gate_step,$(GATE_TEST).$(GATE_SEED),$(call gate_sim,$(GATE_LISTS) -f dv/tb_ports.f +define+DIF_NETLIST,tb,$(GATE_SEED),+TEST=$(GATE_TEST) +SEED=$(GATE_SEED),$(GATE_CELL_MODELS)),env: test $(GATE_TEST) seed,TEST PASSED $(GATE_TEST) seed $(GATE_SEED)); \
	exit $$failed

clean:
	rm -rf $(BUILD)
