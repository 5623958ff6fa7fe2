# Gate-level simulation of the synthesized netlist

GATE_CACHE ?= $(BUILD)/gate/cache

# $(call gate_sim,FILES,TOP,SEED,PLUSARGS,CELL_MODELS)
# Timing is off and no two-state start is drawn, so every register and macro word starts at X
define gate_sim
$(POPPY) sim --cache $(GATE_CACHE) -nospecify +incdir+rtl $(addprefix -v ,$(5)) $(1) \
  --top $(2) --seed $(3) $(4)
endef
