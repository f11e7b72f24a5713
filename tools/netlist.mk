# Commands of the equivalence check and the gate-level simulation

# Synthesis that also writes its inner stages, the hints of the equivalence check
EQUIV_SYNTH  := gatesyn $(CURDIR)/tools/netlist_synth.tcl
EQUIV_BUDGET_S ?= 5400

# A planted fault's proof runs within the mutant run of continuous
# integration. The equivalent rows are proved in under 90 s a top.
MUTANT_PROOF_BUDGET_S ?= 600

# The cell models' timing paths and checks are left out, so the netlist runs
# with zero delay from unknown values.
GLS_OPTIONS  := -nospecify
GLS_FLIP     := +flip=
