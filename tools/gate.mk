# Gate-level simulation of the synthesized netlist

# $(call gate_sim,FILES,TOP,SEED,PLUSARGS,CELL_MODELS)
# Timing is off and no two-state start is drawn, so every register and macro word starts at X.
# No build cache is kept, because each netlist would add over a gigabyte to it.
define gate_sim
$(POPPY) sim -nospecify +incdir+rtl $(addprefix -v ,$(5)) $(1) --top $(2) --seed $(3) $(4)
endef
