# Commands of the simulator, synthesis, layout and equivalence tools

SIM          := poppy sim
SIM_SEED     := --seed
SIM_TOP      := --top
SIM_RANDOM   := --two-state=random:
SIM_RANDOM_SCOPE := --two-state-module
SIM_VERSION  := poppy --version

ELAB         := gatesyn lint --rules chip --no-latches --top ond_top
ELAB_TRUSTED := --ours
SYNTH        := gatesyn
SYNTH_VERSION := gatesyn --version
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_SUMMARY := grep -h "^Note: \[FLOW-040\]"
# Fails unless the results report gives a worst slack of zero or more. A
# report with no timed path gives the worst slack as none, which fails too.
SYNTH_MET    := awk '/^worst slack / {slack = $$3} \
                END {if (slack !~ /^[-+]?[0-9]+(\.[0-9]+)?$$/) { \
                       print "no worst slack in " FILENAME; exit 1} \
                     print "worst slack " slack " ps"; exit slack < 0}'

PNR_EXE      := $(shell command -v laypnr)
EQUIV        := eqcheck
EQUIV_SCRIPT := tools/equiv.sh

# Every tool the checks call must be present, or the run fails
FLOW_TOOLS := poppy gatesyn eqcheck verilator verilator_coverage slang sby yosys

.PHONY: tools-present
tools-present:
	@for tool in $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
