# Equivalence of unit netlists to RTL

EQCHECK         := eqcheck
EQCHECK_JOB     := tools/eqcheck_job.yaml
EQCHECK_BUDGET  ?= 3600
EQCHECK_THREADS ?= 3
# routed proves the layout's netlist, synth the unit synthesis netlist
EQCHECK_FROM    ?= routed
EQCHECK_LIBS     = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

eqcheck_comma := ,
eqcheck_lib_list = $(subst $(eval) ,$(eqcheck_comma) ,$(strip $(foreach lib,$(EQCHECK_LIBS),'$(lib)')))

eqcheck_routed = $(call pnr_results,$(1))/6_final.v
eqcheck_synth  = $(PNR_DIR)/$(1)/synth/$(1).v
eqcheck_netlist = $(if $(filter synth,$(EQCHECK_FROM)),$(call eqcheck_synth,$(1)),$(call eqcheck_routed,$(1)))

# $(call equiv_run,UNIT[,TREE]) proves one unit in $(PNR_DIR)/UNIT/equiv and writes
# its verdict to the file result there as PASS or FAIL, cells, macros, seconds and reason.
# The reference is read from the rtl/ of TREE, by default this tree.
# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below it and it runs from the real path.
define equiv_run
unit=$(1); work=$(PNR_DIR)/$(1)/equiv; netlist=$(call eqcheck_netlist,$(1)); \
stages=$(PNR_DIR)/$(1)/synth/stages; start=$$(date +%s); cells=0; macros=0; \
finish() { \
  verdict=$$1; shift; elapsed=$$(( $$(date +%s) - start )); \
  echo "$$verdict $$cells $$macros $$elapsed $$*" > $$work/result; \
  if [ $$verdict = PASS ]; then echo "eqcheck: $$unit equivalent ($$cells cells, $$macros macros, $$elapsed s)"; \
  else echo "eqcheck: $$unit FAILED: $$* ($$cells cells, $$macros macros, $$elapsed s)"; fi; \
  [ $$verdict = PASS ]; \
}; \
rm -rf $$work; mkdir -p $$work/in; \
echo "eqcheck: $$unit from $$netlist"; \
\
if [ ! -s $$netlist ]; then finish FAIL "no netlist at $$netlist"; exit 1; fi; \
if [ ! -d $$stages ]; then finish FAIL "no synthesis stages at $$stages"; exit 1; fi; \
read -r cells macros < <(awk -v boxes="$(ELAB_MACROS)" \
  'BEGIN { split(boxes, names); for (i in names) box[names[i]] = 1 } \
   /^ +[A-Za-z_][A-Za-z0-9_$$]* +[^ ]+ *\(/ { cells++; if ($$1 in box) macros++ } \
   END { print cells + 0, macros + 0 }' $$netlist); \
cp $$netlist $$work/in/$$unit.v; cp -r $$stages $$work/in/stages; \
\
echo "eqcheck: $$unit reference from $(if $(2),$(2)/)$(RTL_LIST)"; \
out=$$(realpath $$work); \
if ! ( cd $(or $(2),.) && $(GATESYN) ref --top $$unit $(addprefix --lib ,$(EQCHECK_LIBS)) --empty-blackboxes \
     $(addprefix --blackbox ,$(ELAB_MACROS)) -I rtl -f $(RTL_LIST) $(ELAB_MACRO_FILES) \
     --findings $$out/ref.findings -o $$out/in/ref.v ) > $$work/ref.log 2>&1; then \
  tail -5 $$work/ref.log; finish FAIL "the reference was not written"; exit 1; \
fi; \
unknowns=$$(awk '$$1 ~ /^(x|z|undriven|full_case|parallel_case|latch|stop)$$/' $$work/ref.findings | wc -l); \
[ $$unknowns -eq 0 ] || echo "eqcheck: $$unit reference has $$unknowns findings on unknown values, see $$work/ref.findings"; \
\
sed -e "s|@TOP@|$$unit|g" -e "s|@LIBS@|$(eqcheck_lib_list)|" -e "s|@THREADS@|$(EQCHECK_THREADS)|" \
    -e "s|@BUDGET@|$(EQCHECK_BUDGET)|" $(EQCHECK_JOB) > $$work/job.yaml; \
echo "eqcheck: $$unit proving, budget $(EQCHECK_BUDGET) s"; \
status=0; ( cd "$$(realpath $$work)" && timeout $$(( $(EQCHECK_BUDGET) + 300 )) \
  $(EQCHECK) --config job.yaml > eqcheck.log 2>&1 ) || status=$$?; \
verdict=$$(sed -n 's/.*Verdict: \([A-Z-]*\) (exit \([0-9]*\)).*/\1 \2/p' $$work/eqcheck.log | tail -1); \
if [ $$status -eq 0 ] && [ "$$verdict" = "EQUIVALENT 0" ]; then \
  finish PASS "$$(sed -n 's/.*Verdict: EQUIVALENT (exit 0): //p' $$work/eqcheck.log | tail -1)"; \
else \
  case $$status in \
    1) reason="not equivalent" ;; \
    2) reason="no answer within the budget or the search" ;; \
    3) reason="the netlist was refused" ;; \
    4) reason="the job, a library or the reference was refused" ;; \
    124) reason="stopped after $$(( $(EQCHECK_BUDGET) + 300 )) s" ;; \
    *) reason="could not run" ;; \
  esac; \
  grep -E 'Verdict|diagnosis' $$work/eqcheck.log | tail -4 | sed 's/^/  /'; \
  finish FAIL "$$reason (exit $$status, $$verdict)"; \
fi
endef

# Mutant proof, run by scripts/mutants_run.py in a mutant copy. The unit synthesis netlist of
# MUTANT_UNIT is proved against the reference of the unchanged RTL in MUTANT_REFERENCE.
MUTANT_UNIT      ?=
MUTANT_REFERENCE ?=
MUTANT_BUDGET    ?= 600

.PHONY: mutant-equiv
mutant-equiv: EQCHECK_FROM = synth
mutant-equiv: EQCHECK_BUDGET = $(MUTANT_BUDGET)
mutant-equiv:
	@if [ -z "$(MUTANT_UNIT)" ] || [ ! -d "$(MUTANT_REFERENCE)/rtl" ]; then \
	  echo "mutant-equiv: set MUTANT_UNIT and MUTANT_REFERENCE to a unit and a tree with rtl/"; exit 1; fi
	@echo "mutant-equiv: $(MUTANT_UNIT) synthesis"
	@mkdir -p $(PNR_DIR)/$(MUTANT_UNIT)
	@($(call pnr_synth,$(MUTANT_UNIT))) > $(PNR_DIR)/$(MUTANT_UNIT)/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(MUTANT_UNIT)/synth.log; echo "mutant-equiv: $(MUTANT_UNIT) synthesis FAILED"; exit 1; }
	@status=0; ( $(call equiv_run,$(MUTANT_UNIT),$(MUTANT_REFERENCE)) ) || status=$$?; exit $$status
