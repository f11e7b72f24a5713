# Ondangwa-NTT build and test targets

BUILDS     := small large
BUILD_DIR  := build
TEST_DIR   := $(BUILD_DIR)/test
PYTHON     ?= python3
SEED       ?= 1

include tools/flow.mk
include tools/netlist.mk

# unit:testbench top
UNIT_TESTS := bankmap:tb_bankmap \
              scratchpad:tb_scratchpad \
              twiddle:tb_twiddle \
              butterfly:tb_ond_mont_mul \
              butterfly:tb_ond_bfly_array \
              param_gen:tb_param_gen \
              agen:tb_agen \
              dma:tb_dma \
              host:tb_host \
              checker:tb_checker

TOP_TESTS_small := model_selftest param_and_multiply roundtrip target_multiply \
                   descriptor_errors widths pointwise bus_errors reset_traffic rings \
                   registers backpressure flow_control ring_errors resident_ops random_jobs \
                   store_fault_retry load_error_slot prefetch_discard reset_idle reset_busy \
                   record_write_error store_error_other_ring two_sets cpl_ring_full fetch_error \
                   fault_campaign fault_recovery fault_r1_resident fault_r2_select \
                   fault_r7_store fault_r10_twiddle_ecc fault_twiddle_mid_layer \
                   staging_fill store_then_overwrite load_store_overlap commit_wready_stall \
                   commit_slverr_other_ring watchdog_register \
                   fault_store_flag reset_state fault_commit fault_aw fault_prefetch fault_counters \
                   fault_escape fault_valid_held fault_fetch_stuck fault_handover fault_record_aw \
                   fault_handover_retry fault_record_aw_running fault_retry_secret \
                   fault_record_halting fault_fetch_record_retry fault_retry_stopped \
                   fault_record_aw_each
TOP_TESTS_large := $(TOP_TESTS_small) target_busy

# The fault campaign runs 2,000 jobs, past the testbench's default watchdog
PLUSARGS_fault_campaign := +max_cycles=30000000

# Random start: every top-level test of a build, and the unit tests below,
# run once more from random register and RAM contents before reset. Each
# build has its own fixed start seed (name:seed). The fault campaign runs 250
# of its jobs there, because the full 2,000 would add about ten minutes a build.
RANDOM_START_small := ember:4711
RANDOM_START_large := quartz:90125
START_PLUSARGS_fault_campaign := +fault_jobs=250
# unit:testbench top:module given random contents
RANDOM_START_UNITS := dma:tb_dma:ond_dma \
                      checker:tb_checker:ond_checker \
                      agen:tb_agen:ond_seq_agen

.PHONY: all ci lint test elab unit top start vectors synth pnr formal mutants clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix synth-,$(BUILDS))

all: lint test elab

# What continuous integration runs. After lint and elaboration the checks run
# side by side, because the proofs and the mutant runner are long single jobs
# that would otherwise leave most cores idle.
ci: tools-present
	$(MAKE) lint elab
	$(MAKE) test formal sampler-formal ec-formal-ci sampler-leak coverage sampler-coverage mutants

# LINT
lint: $(addprefix lint-,$(BUILDS)) sampler-lint ec-lint

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/ond_$*.f -F rtl/ond_macros.f --top-module ond_top
	slang -F rtl/ond_$*.f -F rtl/ond_macros.f --top ond_top

# ELABORATION
elab: $(addprefix elab-,$(BUILDS)) sampler-elab ec-elab

$(addprefix elab-,$(BUILDS)): elab-%:
	$(ELAB) $(foreach model,$(shell cat rtl/ond_macros.f),$(ELAB_TRUSTED) rtl/$(model)) -F rtl/ond_$*.f

# TESTS
unit_log = $(TEST_DIR)/$(2)/unit_$(1).log
top_log  = $(TEST_DIR)/$(2)/top_$(1).log

define unit_rule
$(call unit_log,$(2),$(3)): FORCE
	@mkdir -p $$(dir $$@)
	@echo "run unit $(1) ($(3))"
	@$(SIM) -F dv/unit/$(1)/tb_$(3).f $(SIM_TOP) $(2) $(SIM_SEED) $(SEED) > $$@ 2>&1; echo $$$$? > $$@.rc
UNIT_LOGS += $(call unit_log,$(2),$(3))
endef

define top_rule
$(call top_log,$(1),$(2)): FORCE
	@mkdir -p $$(dir $$@)
	@echo "run top $(1) ($(2))"
	@$(SIM) -F dv/tb/tb_$(2).f $(SIM_TOP) tb_top $(SIM_SEED) $(SEED) +test=$(1) $(PLUSARGS_$(1)) > $$@ 2>&1; echo $$$$? > $$@.rc
TOP_LOGS += $(call top_log,$(1),$(2))
endef

$(foreach build,$(BUILDS),$(foreach pair,$(UNIT_TESTS),\
  $(eval $(call unit_rule,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))),$(build)))))
$(foreach build,$(BUILDS),$(foreach test,$(TOP_TESTS_$(build)),\
  $(eval $(call top_rule,$(test),$(build)))))

# Random-start runs log as <test>.<start name>.log beside the plain run
start_name = $(word 1,$(subst :, ,$(RANDOM_START_$(1))))
start_seed = $(word 2,$(subst :, ,$(RANDOM_START_$(1))))

define unit_start_rule
$(TEST_DIR)/$(4)/unit_$(2).$(call start_name,$(4)).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run unit $(1) ($(4), random start $(call start_name,$(4)))"
	@$(SIM) -F dv/unit/$(1)/tb_$(4).f $(SIM_TOP) $(2) $(SIM_SEED) $(SEED) \
	  $(SIM_RANDOM)$(call start_seed,$(4)) $(SIM_RANDOM_SCOPE) $(3) > $$@ 2>&1; echo $$$$? > $$@.rc
START_LOGS += $(TEST_DIR)/$(4)/unit_$(2).$(call start_name,$(4)).log
endef

define top_start_rule
$(TEST_DIR)/$(2)/top_$(1).$(call start_name,$(2)).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run top $(1) ($(2), random start $(call start_name,$(2)))"
	@$(SIM) -F dv/tb/tb_$(2).f $(SIM_TOP) tb_top $(SIM_SEED) $(SEED) \
	  $(SIM_RANDOM)$(call start_seed,$(2)) $(SIM_RANDOM_SCOPE) ond_top \
	  +test=$(1) $(PLUSARGS_$(1)) $(START_PLUSARGS_$(1)) > $$@ 2>&1; echo $$$$? > $$@.rc
START_LOGS += $(TEST_DIR)/$(2)/top_$(1).$(call start_name,$(2)).log
endef

$(foreach build,$(BUILDS),$(foreach triple,$(RANDOM_START_UNITS),\
  $(eval $(call unit_start_rule,$(word 1,$(subst :, ,$(triple))),$(word 2,$(subst :, ,$(triple))),\
    $(word 3,$(subst :, ,$(triple))),$(build)))))
$(foreach build,$(BUILDS),$(foreach test,$(TOP_TESTS_$(build)),\
  $(eval $(call top_start_rule,$(test),$(build)))))

unit: $(UNIT_LOGS)
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(UNIT_LOGS)

top: $(TOP_LOGS)
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(TOP_LOGS)

start: $(START_LOGS)
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(START_LOGS)

test: $(UNIT_LOGS) $(TOP_LOGS) $(START_LOGS) vectors sampler-test ec-test
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(UNIT_LOGS) $(TOP_LOGS) $(START_LOGS)

# The committed vector files must match what their generators write. The
# sampler's and the elliptic-curve engine's vectors have folders and rules of
# their own.
vectors:
	@mkdir -p $(BUILD_DIR)/vectors
	$(PYTHON) dv/scripts/gen_vectors.py --out $(BUILD_DIR)/vectors
	$(PYTHON) dv/scripts/smp_trivium.py --out $(BUILD_DIR)/vectors
	diff -r -q -x sampler -x ec -x ec_mul $(BUILD_DIR)/vectors dv/tests/cases

# COVERAGE
# Line, branch and cover-point coverage of the top-level tests and some unit
# tests, built with Verilator
COVERAGE_DIR   := $(BUILD_DIR)/coverage
COVERAGE_MIN   ?= 90
COVERAGE_TESTS ?= param_and_multiply roundtrip target_multiply target_busy descriptor_errors \
                  widths pointwise bus_errors reset_traffic rings registers backpressure \
                  random_jobs resident_ops flow_control ring_errors store_fault_retry \
                  load_error_slot prefetch_discard reset_idle reset_busy record_write_error \
                  store_error_other_ring two_sets cpl_ring_full fetch_error fault_recovery \
                  fault_r7_store fault_r10_twiddle_ecc fault_twiddle_mid_layer fault_campaign \
                  staging_fill store_then_overwrite load_store_overlap commit_wready_stall \
                  commit_slverr_other_ring watchdog_register fault_valid_held fault_fetch_stuck \
                  fault_handover fault_record_aw fault_handover_retry

# fault_r1_resident and fault_r2_select are left out, because Verilator drives
# a net again at once and so never sees their flips on nets.

# The campaign is cut to its first jobs, which already flip every kind of site
# and retry on ring 1. One argument per test, without spaces.
COVERAGE_ARGS_fault_campaign := +fault_jobs=200

COVERAGE_FLAGS := --cc --exe --build --timing --assert --coverage-line --coverage-user \
                  -Wno-fatal -Wno-lint -Wno-style -j 2

# Unit testbenches run as well (unit:testbench), because only they put single
# bit errors into the SECDED decoders and flips into the DMA's commit. Their
# models are given the top-level class name, so one harness serves every model.
COVERAGE_UNITS ?= scratchpad:tb_scratchpad twiddle:tb_twiddle dma:tb_dma

# Each model is built once and each run is its own target, so make -j runs
# them side by side
COVERAGE_MODEL = $(COVERAGE_DIR)/$(1)/obj/tb_top
COVERAGE_UNIT_MODEL = $(COVERAGE_DIR)/$(1)/$(2)/tb_top

define coverage_build_rule
$(call COVERAGE_MODEL,$(1)):
	@mkdir -p $(COVERAGE_DIR)/$(1)/runs
	@echo "build coverage model ($(1))"
	@verilator $(COVERAGE_FLAGS) -F dv/tb/tb_$(1).f dv/scripts/coverage_main.cpp \
	  --top-module tb_top -Mdir $(COVERAGE_DIR)/$(1)/obj -o tb_top \
	  > $(COVERAGE_DIR)/$(1)/build.log 2>&1 \
	  || { tail -20 $(COVERAGE_DIR)/$(1)/build.log; exit 1; }
endef

define coverage_run_rule
$(COVERAGE_DIR)/$(1)/runs/$(2).dat: $(call COVERAGE_MODEL,$(1))
	@echo "run coverage $(2) ($(1))"
	@$(call COVERAGE_MODEL,$(1)) +test=$(2) +seed=$(SEED) $(COVERAGE_ARGS_$(2)) \
	  +verilator+coverage+file+$$@ > $(COVERAGE_DIR)/$(1)/runs/$(2).log 2>&1; \
	  echo "$$$$?" > $(COVERAGE_DIR)/$(1)/runs/$(2).log.rc
	@test -s $$@ || { echo "no coverage from $(1) $(2)"; exit 1; }
COVERAGE_RUNS += $(COVERAGE_DIR)/$(1)/runs/$(2).dat
endef

define coverage_unit_rule
$(COVERAGE_DIR)/$(1)/runs/unit_$(3).dat:
	@mkdir -p $(COVERAGE_DIR)/$(1)/runs
	@echo "build and run coverage $(3) ($(1))"
	@verilator $(COVERAGE_FLAGS) -F dv/unit/$(2)/tb_$(1).f dv/scripts/coverage_main.cpp \
	  --top-module $(3) --prefix Vtb_top -Mdir $(COVERAGE_DIR)/$(1)/$(3) -o tb_top \
	  > $(COVERAGE_DIR)/$(1)/$(3).log 2>&1 \
	  || { tail -20 $(COVERAGE_DIR)/$(1)/$(3).log; exit 1; }
	@$(call COVERAGE_UNIT_MODEL,$(1),$(3)) +verilator+coverage+file+$$@ \
	  > $(COVERAGE_DIR)/$(1)/runs/unit_$(3).log 2>&1; \
	  echo "$$$$?" > $(COVERAGE_DIR)/$(1)/runs/unit_$(3).log.rc
	@test -s $$@ || { echo "no coverage from $(1) $(3)"; exit 1; }
COVERAGE_RUNS += $(COVERAGE_DIR)/$(1)/runs/unit_$(3).dat
endef

$(foreach build,$(BUILDS),$(eval $(call coverage_build_rule,$(build))))
$(foreach build,$(BUILDS),$(foreach test,$(COVERAGE_TESTS),\
  $(eval $(call coverage_run_rule,$(build),$(test)))))
$(foreach build,$(BUILDS),$(foreach pair,$(COVERAGE_UNITS),\
  $(eval $(call coverage_unit_rule,$(build),$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair)))))))

.PHONY: coverage coverage-clean
coverage-clean:
	@rm -rf $(COVERAGE_DIR)

coverage: coverage-clean
	@$(MAKE) --no-print-directory coverage-report

.PHONY: coverage-report
coverage-report: $(COVERAGE_RUNS)
	@for rc in $(COVERAGE_DIR)/*/runs/*.rc; do \
	  test "$$(cat $$rc)" = 0 || echo "failed, coverage still counted: $${rc%.log.rc}"; \
	done
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/*/runs/*.dat
	verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	$(PYTHON) dv/scripts/coverage_report.py --minimum $(COVERAGE_MIN) \
	  $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat

# SYNTHESIS
# FLOW_HOME is the flow folder of an OpenROAD-flow-scripts installation
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_DIR      := $(BUILD_DIR)/synth

# instance:module of every unit kept as its own level
SYNTH_UNITS := u_host:ond_host \
               u_dma:ond_dma \
               u_seq:ond_seq \
               u_param_gen:ond_param_gen \
               u_scratchpad:ond_scratchpad \
               u_twiddle:ond_twiddle \
               u_bfly_array:ond_bfly_array \
               u_checker:ond_checker

synth: $(addprefix synth-,$(BUILDS))

$(addprefix synth-,$(BUILDS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	$(SYNTH) $(SYNTH_SCRIPT) ond_top rtl/ond_$*.f syn/ond_top.sdc \
	  $(SYNTH_DIR)/$* $(ASAP7_PLATFORM) $(SYNTH_UNITS) > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) $(SYNTH_DIR)/$*/synth.log
	@cat $(SYNTH_DIR)/$*/results.rpt
	$(SYNTH_MET) $(SYNTH_DIR)/$*/results.rpt

# LAYOUT
# One unit at a time, synthesized alone (make pnr PNR_BUILD=small PNR_UNIT=ond_twiddle).
# The unit's synthesis reads the layout constraints, so that it works to the
# port budgets that the layout is judged by.
# The large build's butterfly array and checker are past 40,000 cells, so they
# are laid out as one lane and one lane group. Its DMA and scratchpad are past
# that size too but have no lane or group parameter, and are laid out whole.
PNR_ROOT  := build_pnr
PNR_BUILD ?= small
PNR_UNIT  ?= ond_bfly_array
PNR_DIR   := $(PNR_ROOT)/$(PNR_BUILD)/$(PNR_UNIT)
NUM_CORES ?= 3

PNR_UNITS_small := ond_host ond_dma ond_seq ond_param_gen ond_scratchpad ond_twiddle \
                   ond_bfly_array ond_checker
PNR_UNITS_large := ond_host ond_dma ond_seq ond_param_gen ond_scratchpad ond_twiddle \
                   ond_bfly_lane ond_chk_group
PNR_RUNS := $(foreach build,$(BUILDS),$(addprefix pnr-$(build)-,$(PNR_UNITS_$(build))))

.PHONY: pnr-all $(PNR_RUNS)

# The register file's abstract leaves a 0.1 um strip of M4 open at its pin edges,
# under its own supply straps, and the router fills it with wires that break
# spacing. The router gets a copy with that layer obstructed over the whole macro,
# as the other macros of the platform have it. Pins and size are unchanged.
PNR_REGFILE_LEF := $(PNR_ROOT)/lef/fakeregfile_128x64.lef

$(PNR_REGFILE_LEF): $(ASAP7_PLATFORM)/lef/fakeregfile_128x64.lef
	@mkdir -p $(dir $@)
	tmp=$@.$$$$.tmp; \
	sed 's/RECT 0.1 0 8.260 33.600/RECT 0 0 8.360 33.600/' $< > $$tmp; \
	test "$$(grep -c 'RECT 0 0 8.360 33.600' $$tmp)" -eq 4 \
	  || { rm -f $$tmp; echo "register file obstruction not found in $<"; exit 1; }; \
	mv $$tmp $@

pnr: $(PNR_REGFILE_LEF)
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)/synth
	@date +%s > $(PNR_DIR)/start_s
	DESIGN_NAME=$(PNR_UNIT) SYNTH_STAGES_DIR=$(PNR_DIR)/synth/stages $(SYNTH) $(SYNTH_SCRIPT) $(PNR_UNIT) \
	  rtl/ond_$(PNR_BUILD).f syn/pnr/constraint.sdc $(PNR_DIR)/synth $(ASAP7_PLATFORM) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/synth/synth.log; exit 1; }
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  DESIGN_NAME=$(PNR_UNIT) FLOW_VARIANT=$(PNR_BUILD) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/synth/$(PNR_UNIT).v \
	  REGFILE_LEF=$(CURDIR)/$(PNR_REGFILE_LEF) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES) \
	  > $(PNR_DIR)/flow.log 2>&1 \
	  || echo "layout flow failed, see $(PNR_DIR)/flow.log"
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start_s) )) > $(PNR_DIR)/run_time_s
	@$(PYTHON) syn/pnr/check_unit.py --build $(PNR_BUILD) --unit $(PNR_UNIT) $(PNR_DIR) \
	  > $(PNR_DIR)/summary.txt; status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# Every unit of both builds; make -k -j2 pnr-all runs two flows at once. Each
# flow runs its own steps in order (-j1), as parallel steps of one flow race on
# the files they share.
pnr-all: $(PNR_RUNS)
	@cat $(foreach build,$(BUILDS),$(foreach unit,$(PNR_UNITS_$(build)),$(PNR_ROOT)/$(build)/$(unit)/summary.txt))

# The macro copy is made here once, before the flows that share it start
$(PNR_RUNS): pnr-%: $(PNR_REGFILE_LEF)
	$(MAKE) pnr PNR_BUILD=$(firstword $(subst -, ,$*)) PNR_UNIT=$(patsubst $(firstword $(subst -, ,$*))-%,%,$*)

# LAYOUT EQUIVALENCE
# The routed netlist of one unit against its RTL (make equiv-unit PNR_BUILD=small PNR_UNIT=ond_twiddle),
# or of every unit (make equiv-pnr)
EQUIV_RUNS := $(foreach build,$(BUILDS),$(addprefix equiv-$(build)-,$(PNR_UNITS_$(build))))

.PHONY: equiv-unit equiv-pnr $(EQUIV_RUNS)

# Every unknown of the reference is matched, none taken as don't care
equiv-unit:
	EQUIV_MATCH_X=1 $(EQUIV_SCRIPT) unit $(PNR_DIR)/equiv $(PNR_UNIT) \
	  $(PNR_DIR)/results/asap7/ondangwa/$(PNR_BUILD)/6_final.v $(PNR_DIR)/synth/stages \
	  $(ASAP7_PLATFORM) $(EQUIV_BUDGET_S) rtl/ond_$(PNR_BUILD).f rtl/ond_macros.f

equiv-pnr: $(EQUIV_RUNS)

$(EQUIV_RUNS): equiv-%:
	$(MAKE) equiv-unit PNR_BUILD=$(firstword $(subst -, ,$*)) PNR_UNIT=$(patsubst $(firstword $(subst -, ,$*))-%,%,$*)

# MUTANTS
# Planted one-line faults, each applied to a copy of the tree (dv/mutants)
mutants:
	$(PYTHON) dv/mutants/run.py --work $(BUILD_DIR)/mutants

# Proof of a row that survives its test, run in the row's copy
# (make mutant-proof MUTANT_PROOF="large ond_scratchpad" MUTANT_ORIGINAL=<tree>).
# Each named top is synthesized from the copy's RTL with the build's package
# and proved equal, from one reset cycle on and with every unknown matched, to
# the reference written from the original tree's RTL. Synthesis leaves
# assertions and other simulation-only code out, so the proof covers the
# hardware alone, and a fault that only an assertion sees is equivalent there.
# The copy's netlist is not checked against the copy's RTL, because make equiv
# already covers synthesis of the tree. Logic outside the named tops is not
# compared, so the tops must hold every instance of the changed module.
MUTANT_PROOF_DIR     := $(BUILD_DIR)/mutant_proof
MUTANT_LISTS_large   := rtl/ond_large.f rtl/ond_macros.f
MUTANT_LISTS_small   := rtl/ond_small.f rtl/ond_macros.f
MUTANT_LISTS_sampler := rtl/ond_sampler.f
MUTANT_LISTS_ec      := rtl/ond_ec.f rtl/ond_macros.f
mutant_build := $(firstword $(MUTANT_PROOF))
mutant_lists := $(MUTANT_LISTS_$(mutant_build))
mutant_tops  := $(wordlist 2,$(words $(MUTANT_PROOF)),$(MUTANT_PROOF))

.PHONY: mutant-proof
mutant-proof: $(addprefix mutant-proof-,$(mutant_tops))
	@test -n "$(mutant_tops)" || { echo "no top to prove in MUTANT_PROOF=\"$(MUTANT_PROOF)\""; exit 1; }

mutant-proof-%:
	@test -n "$(mutant_lists)" || { echo "no file list for build \"$(mutant_build)\""; exit 1; }
	@test -f "$(MUTANT_ORIGINAL)/$(firstword $(mutant_lists))" \
	  || { echo "no original tree in MUTANT_ORIGINAL=\"$(MUTANT_ORIGINAL)\""; exit 1; }
	@rm -rf $(MUTANT_PROOF_DIR)/$*
	@mkdir -p $(MUTANT_PROOF_DIR)/$*
	$(EQUIV_SYNTH) $(MUTANT_PROOF_DIR)/$*/stages $* $(firstword $(mutant_lists)) syn/ond_top.sdc \
	  $(MUTANT_PROOF_DIR)/$* $(ASAP7_PLATFORM) > $(MUTANT_PROOF_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(MUTANT_PROOF_DIR)/$*/synth.log; exit 1; }
	EQUIV_MATCH_X=1 $(EQUIV_SCRIPT) unit $(MUTANT_PROOF_DIR)/$*/equiv $* $(MUTANT_PROOF_DIR)/$*/$*.v \
	  $(MUTANT_PROOF_DIR)/$*/stages $(ASAP7_PLATFORM) $(MUTANT_PROOF_BUDGET_S) \
	  $(abspath $(addprefix $(MUTANT_ORIGINAL)/,$(mutant_lists)))

# FORMAL
# Bounded proof of the ring manager (depth in ring.sby) and its cover points
.PHONY: formal-ring-bmc formal-ring-cover
formal: formal-ring-bmc formal-ring-cover

formal-ring-bmc formal-ring-cover: formal-ring-%:
	sby -f -d $(BUILD_DIR)/formal/ring_$* formal/ring/ring.sby $*

# NETLIST CHECKS
# Release checks of the synthesized netlists and the routed units, outside
# continuous integration. A netlist that is missing is synthesized with its
# inner stages, which guide the equivalence check and leave the netlist as
# make synth writes it.
NETLIST_DIR  := $(BUILD_DIR)/netlist
FLIP_KINDS   := agen pipe burst pack
GLS_TEST     ?= param_and_multiply
GLS_CELLS     = $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                $(ASAP7_PLATFORM)/verilog/stdcell/empty.v

.PHONY: netlist equiv gls flips
.PHONY: $(addprefix equiv-,$(BUILDS)) $(addprefix gls-,$(BUILDS))

netlist: equiv gls flips

# The netlists stay after a run, so that a later check reuses them, and are
# made again when the RTL changes.
NETLIST_RTL := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh)
.SECONDARY: $(foreach build,$(BUILDS),$(SYNTH_DIR)/$(build)/ond_top.v $(SYNTH_DIR)/$(build)/registers.tsv \
  $(NETLIST_DIR)/$(build)/ond_top.v $(NETLIST_DIR)/$(build)/flip_sites.svh)

$(SYNTH_DIR)/%/ond_top.v $(SYNTH_DIR)/%/registers.tsv $(SYNTH_DIR)/%/stages/hints.lec: $(NETLIST_RTL)
	@mkdir -p $(SYNTH_DIR)/$*
	$(EQUIV_SYNTH) $(SYNTH_DIR)/$*/stages ond_top rtl/ond_$*.f syn/ond_top.sdc \
	  $(SYNTH_DIR)/$* $(ASAP7_PLATFORM) $(SYNTH_UNITS) > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/synth.log; exit 1; }

# Equivalence of each build, whole, with every unknown of the reference matched
equiv: $(addprefix equiv-,$(BUILDS))

$(addprefix equiv-,$(BUILDS)): equiv-%: $(SYNTH_DIR)/%/stages/hints.lec
	@mkdir -p $(NETLIST_DIR)/$*
	EQUIV_MATCH_X=1 $(EQUIV_SCRIPT) whole $(NETLIST_DIR)/$*/equiv ond_top $(SYNTH_DIR)/$*/ond_top.v \
	  $(SYNTH_DIR)/$*/stages $(ASAP7_PLATFORM) $(EQUIV_BUDGET_S) rtl/ond_$*.f

# The testbench reaches ports of the units by their bus names
$(NETLIST_DIR)/%/ond_top.v: $(SYNTH_DIR)/%/ond_top.v
	@mkdir -p $(dir $@)
	$(PYTHON) dv/netlist/bus_view.py $< $@

$(NETLIST_DIR)/%/flip_sites.svh: $(SYNTH_DIR)/%/registers.tsv $(SYNTH_DIR)/%/ond_top.v
	@mkdir -p $(dir $@)
	$(PYTHON) dv/netlist/flip_sites.py $^ $@

# One top-level test on each netlist, from unknown values
gls: $(addprefix gls-,$(BUILDS))

$(addprefix gls-,$(BUILDS)): gls-%: $(NETLIST_DIR)/%/ond_top.v
	@echo "run netlist $(GLS_TEST) ($*)"
	@$(SIM) -F dv/netlist/tb_$*.f $< $(GLS_CELLS) $(GLS_OPTIONS) $(SIM_TOP) tb_top \
	  $(SIM_SEED) $(SEED) +test=$(GLS_TEST) > $(NETLIST_DIR)/$*/gls_$(GLS_TEST).log 2>&1 \
	  || { tail -20 $(NETLIST_DIR)/$*/gls_$(GLS_TEST).log; exit 1; }
	@grep -h "^RESULT: control\|passed," $(NETLIST_DIR)/$*/gls_$(GLS_TEST).log

# One flip of each kind of check copy in each netlist
define flip_rule
flip-$(1)-$(2): $(NETLIST_DIR)/$(2)/ond_top.v $(NETLIST_DIR)/$(2)/flip_sites.svh
	@echo "run netlist flip $(1) ($(2))"
	@$$(SIM) -F dv/netlist/tb_flip.f -F dv/netlist/tb_$(2).f +incdir+$(NETLIST_DIR)/$(2) \
	  $(NETLIST_DIR)/$(2)/ond_top.v $$(GLS_CELLS) $$(GLS_OPTIONS) $$(SIM_TOP) tb_top \
	  $$(SIM_SEED) $$(SEED) +test=netlist_flip_$(1) $$(GLS_FLIP)$(1) > $(NETLIST_DIR)/$(2)/flip_$(1).log 2>&1 \
	  || { tail -20 $(NETLIST_DIR)/$(2)/flip_$(1).log; exit 1; }
	@grep -h "^RESULT: netlist flip" $(NETLIST_DIR)/$(2)/flip_$(1).log
FLIP_TARGETS += flip-$(1)-$(2)
endef

$(foreach build,$(BUILDS),$(foreach kind,$(FLIP_KINDS),\
  $(eval $(call flip_rule,$(kind),$(build)))))

.PHONY: $(FLIP_TARGETS)
flips: $(FLIP_TARGETS)


# SAMPLER LEAKAGE
# Fixed-versus-random t-test of the sampler (target S2). Probes come from the
# synthesized netlist, values from a Verilator model of the RTL that exposes
# every register. sampler-leak is the short run of continuous integration;
# sampler-leak-full runs more traces and every configuration below.
LEAK_DIR      := $(BUILD_DIR)/sampler/leak
LEAK_SDC      := syn/ond_top.sdc
LEAK_SOURCES   = $(addprefix rtl/,$(filter-out +incdir+%,$(shell cat rtl/ond_sampler.f)))
LEAK_LIBERTY   = $(addprefix $(ASAP7_PLATFORM)/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
                   INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
# These units hold public configuration and counters, or randomness that
# never meets the data, so their cells get no probe of their own. Their
# registers are still tested bit by bit, and as members of other probes.
LEAK_SKIP     := u_regs/ u_prng/ u_uniform/
LEAK_FLAGS    := --cc --exe --build -O2 --assert -Wno-fatal -Wno-lint -Wno-style \
                 -CFLAGS "-O1 -std=c++17" -j 2

# name:traces:window:eta:q:percent of cycles with output ready:seed
# Two generator instances on one IV show at q = 17 within a few thousand
# traces, but not at q = 3,329, so the short run has a second configuration.
LEAK_SHORT    := short:6000:40:3:3329:100:leak-short \
                 short-q17:3000:40:2:17:100:leak-short-small-q
LEAK_FULL     := eta3-q3329:20000:64:3:3329:100:leak-full-kyber \
                 eta2-q17:20000:64:2:17:100:leak-full-small-q \
                 eta3-q2147483647-stalls:20000:64:3:2147483647:80:leak-full-wide-q-stalls

.PHONY: sampler-leak sampler-leak-full

$(LEAK_DIR)/synth/ond_smp_top.v: $(LEAK_SOURCES) $(LEAK_SDC)
	@mkdir -p $(LEAK_DIR)/synth
	$(SYNTH) $(SYNTH_SCRIPT) ond_smp_top rtl/ond_sampler.f $(LEAK_SDC) $(LEAK_DIR)/synth \
	  $(ASAP7_PLATFORM) > $(LEAK_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(LEAK_DIR)/synth/synth.log; exit 1; }

$(LEAK_DIR)/probes.txt: $(LEAK_DIR)/synth/ond_smp_top.v dv/sampler/leak/probes.py
	$(PYTHON) dv/sampler/leak/probes.py $< $(LEAK_DIR)/synth/registers.tsv $@ \
	  --liberty $(LEAK_LIBERTY) --skip $(LEAK_SKIP)

$(LEAK_DIR)/obj/leak: $(LEAK_SOURCES) dv/sampler/leak/leak_main.cpp dv/sampler/leak/leak_common.h \
                     dv/sampler/leak/public.vlt
	@mkdir -p $(LEAK_DIR)
	verilator $(LEAK_FLAGS) dv/sampler/leak/public.vlt -F rtl/ond_sampler.f dv/sampler/leak/leak_main.cpp \
	  --top-module ond_smp_top -Mdir $(LEAK_DIR)/obj -o leak > $(LEAK_DIR)/build.log 2>&1 \
	  || { tail -20 $(LEAK_DIR)/build.log; exit 1; }

leak_field = $(word $(2),$(subst :, ,$(1)))

define leak_rule
$(LEAK_DIR)/$(call leak_field,$(1),1).txt: $(LEAK_DIR)/obj/leak $(LEAK_DIR)/probes.txt FORCE
	@echo "run leakage $(call leak_field,$(1),1)"
	@$(LEAK_DIR)/obj/leak +probes=$(LEAK_DIR)/probes.txt +report=$$@ \
	  +traces=$(call leak_field,$(1),2) +window=$(call leak_field,$(1),3) \
	  +eta=$(call leak_field,$(1),4) +q=$(call leak_field,$(1),5) +ready=$(call leak_field,$(1),6) \
	  +seed=$(call leak_field,$(1),7) \
	  > $(LEAK_DIR)/$(call leak_field,$(1),1).log 2>&1; \
	  status=$$$$?; cat $(LEAK_DIR)/$(call leak_field,$(1),1).log; exit $$$$status
endef

$(foreach run,$(LEAK_SHORT) $(LEAK_FULL),$(eval $(call leak_rule,$(run))))

# Exact check of the masked adder alone. Every sharing and fresh bit of one
# coefficient is enumerated at eta 2 and 3, and each glitch-extended probe of
# the adder's own netlist, output ports included, must then have the same
# distribution for every secret.
EXACT_DIR     := $(LEAK_DIR)/popcount
EXACT_LIST    := dv/sampler/leak/popcount.f
EXACT_SOURCES := $(addprefix rtl/sampler/,ond_smp_pkg.sv ond_smp_and.sv ond_smp_popcount.sv)

$(EXACT_DIR)/synth/ond_smp_popcount.v: $(EXACT_SOURCES) $(EXACT_LIST) $(LEAK_SDC)
	@mkdir -p $(EXACT_DIR)/synth
	$(SYNTH) $(SYNTH_SCRIPT) ond_smp_popcount $(EXACT_LIST) $(LEAK_SDC) $(EXACT_DIR)/synth \
	  $(ASAP7_PLATFORM) > $(EXACT_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(EXACT_DIR)/synth/synth.log; exit 1; }

$(EXACT_DIR)/probes.txt: $(EXACT_DIR)/synth/ond_smp_popcount.v dv/sampler/leak/probes.py
	$(PYTHON) dv/sampler/leak/probes.py $< $(EXACT_DIR)/synth/registers.tsv $@ \
	  --liberty $(LEAK_LIBERTY) --observed group0_i group1_i fresh_i --outputs

$(EXACT_DIR)/obj/exact: $(EXACT_SOURCES) $(EXACT_LIST) dv/sampler/leak/exact_main.cpp dv/sampler/leak/leak_common.h \
                      dv/sampler/leak/public.vlt
	@mkdir -p $(EXACT_DIR)
	verilator $(LEAK_FLAGS) dv/sampler/leak/public.vlt -F $(EXACT_LIST) dv/sampler/leak/exact_main.cpp \
	  --top-module ond_smp_popcount -Mdir $(EXACT_DIR)/obj -o exact > $(EXACT_DIR)/build.log 2>&1 \
	  || { tail -20 $(EXACT_DIR)/build.log; exit 1; }

$(EXACT_DIR)/eta%.txt: $(EXACT_DIR)/obj/exact $(EXACT_DIR)/probes.txt FORCE
	@echo "run exact probe check of the adder, eta $*"
	@$(EXACT_DIR)/obj/exact +probes=$(EXACT_DIR)/probes.txt +report=$@ +eta=$* \
	  > $(EXACT_DIR)/eta$*.log 2>&1; status=$$?; cat $(EXACT_DIR)/eta$*.log; exit $$status

.PHONY: sampler-leak-exact
sampler-leak-exact: $(EXACT_DIR)/eta3.txt $(EXACT_DIR)/eta2.txt

# The exact check is listed last, so that a serial run still gives the t-test
# figures of a planted bug that the exact check catches.
sampler-leak: $(foreach run,$(LEAK_SHORT),$(LEAK_DIR)/$(call leak_field,$(run),1).txt) sampler-leak-exact

sampler-leak-full: $(foreach run,$(LEAK_FULL),$(LEAK_DIR)/$(call leak_field,$(run),1).txt)

# SAMPLER FORMAL
# Bounded proofs of the sampler's stream properties at n = 4, with the
# randomness valids left free (depths in formal/sampler/sampler.sby), and
# their cover points
.PHONY: sampler-formal

sampler-formal:
	sby -f -d $(BUILD_DIR)/formal/sampler_counts formal/sampler/sampler.sby counts
	sby -f -d $(BUILD_DIR)/formal/sampler_data formal/sampler/sampler.sby data
	sby -f -d $(BUILD_DIR)/formal/sampler_cover formal/sampler/sampler.sby cover

# The count and order properties for traces of any length, outside CI because
# the engine's run time varies widely from run to run on the same model
.PHONY: sampler-formal-unbounded

sampler-formal-unbounded:
	sby -f -d $(BUILD_DIR)/formal/sampler_unbounded formal/sampler/sampler.sby unbounded

clean:
	rm -rf $(BUILD_DIR)

FORCE:

# SAMPLER RTL
SAMPLER_TOP       := ond_smp_top
SAMPLER_LIST      := rtl/ond_sampler.f
SAMPLER_SYNTH_DIR := $(BUILD_DIR)/sampler/synth

# instance:module of every sampler unit kept as its own level
SAMPLER_UNITS := u_regs:ond_smp_regs \
                 u_prng:ond_smp_prng \
                 u_uniform:ond_smp_uniform \
                 u_unpack:ond_smp_unpack \
                 u_popcount:ond_smp_popcount \
                 u_b2a:ond_smp_b2a

.PHONY: sampler-lint sampler-elab sampler-synth

sampler-lint:
	verilator --lint-only -Wall rtl/lint.vlt rtl/lint_sampler.vlt -F $(SAMPLER_LIST) --top-module $(SAMPLER_TOP)
	slang -F $(SAMPLER_LIST) --top $(SAMPLER_TOP)

# The elaboration check names the engine's top, so the sampler swaps its own in.
sampler-elab:
	$(subst --top ond_top,--top $(SAMPLER_TOP),$(ELAB)) -F $(SAMPLER_LIST)

sampler-synth:
	@mkdir -p $(SAMPLER_SYNTH_DIR)
	$(SYNTH) $(SYNTH_SCRIPT) $(SAMPLER_TOP) $(SAMPLER_LIST) syn/ond_top.sdc \
	  $(SAMPLER_SYNTH_DIR) $(ASAP7_PLATFORM) $(SAMPLER_UNITS) > $(SAMPLER_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SAMPLER_SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) $(SAMPLER_SYNTH_DIR)/synth.log
	@cat $(SAMPLER_SYNTH_DIR)/results.rpt

# SAMPLER TESTS
SMP_DIR      := $(BUILD_DIR)/sampler
SMP_TEST_DIR := $(SMP_DIR)/test
SMP_TB       := dv/sampler/tb/tb_smp.f
# reduced_n runs on a block built with n from 8, and only there
SMP_REDUCED_TB := dv/sampler/tb/tb_smp_reduced.f
SMP_TESTS    := model_selftest registers vectors back_to_back target_s1 short_packet \
                long_packet abort_in_flight abort_edges enable_clear_in_flight config_errors \
                config_refused modulus_change eta_change entropy_stall reset_traffic \
                share_stats random_traffic

# Random start: every sampler test once more from random register contents of
# the whole block (name:seed)
SMP_RANDOM_START := flint:27182

smp_start_name = $(word 1,$(subst :, ,$(SMP_RANDOM_START)))
smp_start_seed = $(word 2,$(subst :, ,$(SMP_RANDOM_START)))

# Arguments: test, bench file list, bench top
define smp_test_rule
$(SMP_TEST_DIR)/top_$(1).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run sampler $(1)"
	@$(SIM) -F $(2) $(SIM_TOP) $(3) $(SIM_SEED) $(SEED) +seed=$(SEED) +test=$(1) > $$@ 2>&1; echo $$$$? > $$@.rc
$(SMP_TEST_DIR)/top_$(1).$(smp_start_name).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run sampler $(1) (random start $(smp_start_name))"
	@$(SIM) -F $(2) $(SIM_TOP) $(3) $(SIM_SEED) $(SEED) +seed=$(SEED) \
	  $(SIM_RANDOM)$(smp_start_seed) $(SIM_RANDOM_SCOPE) ond_smp_top +test=$(1) > $$@ 2>&1; echo $$$$? > $$@.rc
SMP_LOGS += $(SMP_TEST_DIR)/top_$(1).log $(SMP_TEST_DIR)/top_$(1).$(smp_start_name).log
endef

# A unit bench runs once more from random contents of one module. Arguments:
# folder, bench top, that module, log path without .log, start name, start seed.
define smp_unit_rule
$(4).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run sampler unit $(1)"
	@$(SIM) -F dv/sampler/unit/$(1)/$(2).f $(SIM_TOP) $(2) $(SIM_SEED) $(SEED) +seed=$(SEED) > $$@ 2>&1; echo $$$$? > $$@.rc
$(4).$(5).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run sampler unit $(1) (random start $(5))"
	@$(SIM) -F dv/sampler/unit/$(1)/$(2).f $(SIM_TOP) $(2) $(SIM_SEED) $(SEED) +seed=$(SEED) \
	  $(SIM_RANDOM)$(6) $(SIM_RANDOM_SCOPE) $(3) > $$@ 2>&1; echo $$$$? > $$@.rc
SMP_UNIT_LOGS += $(4).log $(4).$(5).log
endef

$(foreach test,$(SMP_TESTS),$(eval $(call smp_test_rule,$(test),$(SMP_TB),tb_smp)))
$(eval $(call smp_test_rule,reduced_n,$(SMP_REDUCED_TB),tb_smp_reduced))

# The converter's bench logs beside the block's tests and starts from the
# block's seed. The mask generator, uniform source, register and masked adder
# benches log under the engine's test folder, where the mutant runs read them,
# and start from seed ember.
$(eval $(call smp_unit_rule,adder_b2a,tb_smp_adder_b2a,ond_smp_b2a,\
  $(SMP_TEST_DIR)/unit_tb_smp_adder_b2a,$(smp_start_name),$(smp_start_seed)))
$(foreach unit,prng uniform regs popcount,\
  $(eval $(call smp_unit_rule,$(unit),tb_$(unit),ond_smp_$(unit),$(TEST_DIR)/sampler/unit_$(unit),ember,4711)))

.PHONY: sampler-test sampler-unit sampler-vectors sampler-coverage
sampler-test: $(SMP_LOGS) $(SMP_UNIT_LOGS) sampler-vectors
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(SMP_LOGS) $(SMP_UNIT_LOGS)

sampler-unit: $(SMP_UNIT_LOGS)
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(SMP_UNIT_LOGS)

# The committed sampler vectors must match what their generator writes
sampler-vectors:
	@mkdir -p $(SMP_DIR)/vectors
	$(PYTHON) dv/scripts/gen_smp_vectors.py --out $(SMP_DIR)/vectors
	diff -r -q $(SMP_DIR)/vectors dv/tests/cases/sampler

# Line, branch and cover-point coverage of the sampler's tests, built with Verilator
SMP_COVERAGE_DIR   := $(SMP_DIR)/coverage
SMP_COVERAGE_MODEL := $(SMP_COVERAGE_DIR)/obj/tb_top
SMP_COVERAGE_TESTS ?= $(filter-out model_selftest,$(SMP_TESTS))

$(SMP_COVERAGE_MODEL):
	@mkdir -p $(SMP_COVERAGE_DIR)/runs
	@echo "build sampler coverage model"
	@verilator $(COVERAGE_FLAGS) -F $(SMP_TB) dv/scripts/coverage_main.cpp \
	  --top-module tb_smp --prefix Vtb_top -Mdir $(SMP_COVERAGE_DIR)/obj -o tb_top \
	  > $(SMP_COVERAGE_DIR)/build.log 2>&1 \
	  || { tail -20 $(SMP_COVERAGE_DIR)/build.log; exit 1; }

define smp_coverage_rule
$(SMP_COVERAGE_DIR)/runs/$(1).dat: $(SMP_COVERAGE_MODEL)
	@echo "run sampler coverage $(1)"
	@$(SMP_COVERAGE_MODEL) +test=$(1) +seed=$(SEED) \
	  +verilator+coverage+file+$$@ > $(SMP_COVERAGE_DIR)/runs/$(1).log 2>&1; \
	  echo "$$$$?" > $(SMP_COVERAGE_DIR)/runs/$(1).log.rc
	@test -s $$@ || { echo "no coverage from sampler $(1)"; exit 1; }
SMP_COVERAGE_RUNS += $(SMP_COVERAGE_DIR)/runs/$(1).dat
endef

$(foreach test,$(SMP_COVERAGE_TESTS),$(eval $(call smp_coverage_rule,$(test))))

# A failing run still counts, but fails the target
sampler-coverage:
	@rm -rf $(SMP_COVERAGE_DIR)
	@$(MAKE) --no-print-directory $(SMP_COVERAGE_RUNS)
	@status=0; for rc in $(SMP_COVERAGE_DIR)/runs/*.rc; do \
	  test "$$(cat $$rc)" = 0 || { echo "failed: $${rc%.log.rc}"; status=1; }; \
	done; \
	verilator_coverage --write $(SMP_COVERAGE_DIR)/merged.dat $(SMP_COVERAGE_DIR)/runs/*.dat && \
	verilator_coverage --write-info $(SMP_COVERAGE_DIR)/merged.info $(SMP_COVERAGE_DIR)/merged.dat && \
	$(PYTHON) dv/sampler/tb/coverage_report.py --minimum $(COVERAGE_MIN) \
	  $(SMP_COVERAGE_DIR)/merged.info $(SMP_COVERAGE_DIR)/merged.dat || status=1; \
	exit $$status

# SAMPLER SIGN-OFF
# Release checks of the sampler, outside continuous integration. The block is
# laid out whole from the layout config and constraint file of the engine.
# The netlist of the equivalence check and of the netlist test is synthesized
# as make sampler-synth does, with its inner stages kept as hints.
SAMPLER_NETLIST_DIR := $(BUILD_DIR)/sampler/netlist
SAMPLER_GLS_TEST    ?= vectors

.PHONY: sampler-signoff sampler-synth-met sampler-pnr sampler-equiv sampler-equiv-synth \
        sampler-equiv-pnr sampler-gls

# In order, because the layout equivalence reads the layout's netlist
sampler-signoff:
	$(MAKE) sampler-synth-met
	$(MAKE) sampler-pnr
	$(MAKE) sampler-equiv
	$(MAKE) sampler-gls
	$(MAKE) sampler-gls-pnr

# No endpoint may fail in the synthesis timing report
sampler-synth-met: sampler-synth
	$(SYNTH_MET) $(SAMPLER_SYNTH_DIR)/results.rpt

sampler-pnr:
	$(MAKE) pnr PNR_BUILD=sampler PNR_UNIT=$(SAMPLER_TOP)

SAMPLER_SOURCES := $(addprefix rtl/,$(filter %.sv,$(shell cat $(SAMPLER_LIST)))) \
                   syn/ond_top.sdc $(SYNTH_SCRIPT)

$(SAMPLER_NETLIST_DIR)/$(SAMPLER_TOP).v $(SAMPLER_NETLIST_DIR)/stages/hints.lec &: $(SAMPLER_SOURCES)
	@mkdir -p $(SAMPLER_NETLIST_DIR)
	$(EQUIV_SYNTH) $(SAMPLER_NETLIST_DIR)/stages $(SAMPLER_TOP) $(SAMPLER_LIST) syn/ond_top.sdc \
	  $(SAMPLER_NETLIST_DIR) $(ASAP7_PLATFORM) $(SAMPLER_UNITS) > $(SAMPLER_NETLIST_DIR)/synth.log 2>&1 \
	  || { tail -20 $(SAMPLER_NETLIST_DIR)/synth.log; exit 1; }

sampler-equiv: sampler-equiv-synth sampler-equiv-pnr

# Every unknown of the reference is matched, not taken as don't care
sampler-equiv-synth: $(SAMPLER_NETLIST_DIR)/stages/hints.lec
	EQUIV_MATCH_X=1 $(EQUIV_SCRIPT) whole $(SAMPLER_NETLIST_DIR)/equiv $(SAMPLER_TOP) \
	  $(SAMPLER_NETLIST_DIR)/$(SAMPLER_TOP).v $(SAMPLER_NETLIST_DIR)/stages $(ASAP7_PLATFORM) \
	  $(EQUIV_BUDGET_S) $(SAMPLER_LIST)

# The routed netlist of make sampler-pnr
sampler-equiv-pnr:
	EQUIV_MATCH_X=1 $(MAKE) equiv-unit PNR_BUILD=sampler PNR_UNIT=$(SAMPLER_TOP)

# One sampler test on the synthesized netlist from unknown values
sampler-gls: $(SAMPLER_NETLIST_DIR)/$(SAMPLER_TOP).v
	@echo "run sampler netlist $(SAMPLER_GLS_TEST)"
	@$(SIM) -F dv/netlist/tb_sampler.f $< $(GLS_CELLS) $(GLS_OPTIONS) $(SIM_TOP) tb_smp \
	  $(SIM_SEED) $(SEED) +seed=$(SEED) +test=$(SAMPLER_GLS_TEST) \
	  > $(SAMPLER_NETLIST_DIR)/gls_$(SAMPLER_GLS_TEST).log 2>&1 \
	  || { tail -20 $(SAMPLER_NETLIST_DIR)/gls_$(SAMPLER_GLS_TEST).log; exit 1; }
	@grep -h "^RESULT: control\|passed," $(SAMPLER_NETLIST_DIR)/gls_$(SAMPLER_GLS_TEST).log

# The same test on the routed netlist of make sampler-pnr
SAMPLER_ROUTED := $(PNR_ROOT)/sampler/$(SAMPLER_TOP)/results/asap7/ondangwa/sampler/6_final.v

.PHONY: sampler-gls-pnr
sampler-gls-pnr:
	@test -f $(SAMPLER_ROUTED) || { echo "missing routed netlist $(SAMPLER_ROUTED)"; exit 1; }
	@echo "run sampler routed netlist $(SAMPLER_GLS_TEST)"
	@mkdir -p $(SAMPLER_NETLIST_DIR)
	@$(SIM) -F dv/netlist/tb_sampler.f $(SAMPLER_ROUTED) $(GLS_CELLS) $(GLS_OPTIONS) $(SIM_TOP) tb_smp \
	  $(SIM_SEED) $(SEED) +seed=$(SEED) +test=$(SAMPLER_GLS_TEST) \
	  > $(SAMPLER_NETLIST_DIR)/gls_routed_$(SAMPLER_GLS_TEST).log 2>&1 \
	  || { tail -20 $(SAMPLER_NETLIST_DIR)/gls_routed_$(SAMPLER_GLS_TEST).log; exit 1; }
	@grep -h "^RESULT: control\|passed," $(SAMPLER_NETLIST_DIR)/gls_routed_$(SAMPLER_GLS_TEST).log

# ELLIPTIC-CURVE ENGINE
EC_TOP       := ond_ec_top
EC_LIST      := rtl/ond_ec.f
EC_DIR       := $(BUILD_DIR)/ec
EC_TB        := dv/ec/tb/tb_ec.f
EC_TEST_LIST := dv/ec/tb/tests.txt
EC_TEST_DIR  := $(EC_DIR)/test
EC_SYNTH_DIR := $(EC_DIR)/synth

# instance:module of every unit kept as its own level
EC_UNITS := u_regs:ond_ec_regs \
            u_rf:ond_ec_rf \
            u_seq:ond_ec_seq \
            u_mul:ond_ec_mul \
            u_add:ond_ec_add \
            u_rng:ond_ec_rng \
            u_check:ond_ec_check

.PHONY: ec-lint ec-elab ec-test ec-unit ec-synth ec-synth-met

ec-lint:
	verilator --lint-only -Wall rtl/lint.vlt rtl/lint_ec.vlt -F $(EC_LIST) -F rtl/ond_macros.f \
	  --top-module $(EC_TOP)
	slang -F $(EC_LIST) -F rtl/ond_macros.f --top $(EC_TOP)

ec-elab:
	$(subst --top ond_top,--top $(EC_TOP),$(ELAB)) \
	  $(foreach model,$(shell cat rtl/ond_macros.f),$(ELAB_TRUSTED) rtl/$(model)) -F $(EC_LIST)

# EC TESTS
# Every test of the list runs once on SEED and once more from random contents
# of the whole block (name:seed). Logs are named ec_<test>, so that a known
# issue of the engine is never matched by a sampler test of the same name.
EC_TESTS        := $(shell sed 's/\#.*//' $(EC_TEST_LIST) 2>/dev/null)
EC_RANDOM_START := slate:16180

ec_start_name = $(word 1,$(subst :, ,$(EC_RANDOM_START)))
ec_start_seed = $(word 2,$(subst :, ,$(EC_RANDOM_START)))

define ec_test_rule
$(EC_TEST_DIR)/ec_$(1).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run ec $(1)"
	@$(SIM) -F $(EC_TB) $(SIM_TOP) tb_ec $(SIM_SEED) $(SEED) +seed=$(SEED) \
	  +test=$(1) $(EC_PLUSARGS_$(1)) > $$@ 2>&1; echo $$$$? > $$@.rc
$(EC_TEST_DIR)/ec_$(1).$(ec_start_name).log: FORCE
	@mkdir -p $$(dir $$@)
	@echo "run ec $(1) (random start $(ec_start_name))"
	@$(SIM) -F $(EC_TB) $(SIM_TOP) tb_ec $(SIM_SEED) $(SEED) +seed=$(SEED) \
	  $(SIM_RANDOM)$(ec_start_seed) $(SIM_RANDOM_SCOPE) $(EC_TOP) +test=$(1) $(EC_PLUSARGS_$(1)) \
	  > $$@ 2>&1; echo $$$$? > $$@.rc
EC_LOGS += $(EC_TEST_DIR)/ec_$(1).log $(EC_TEST_DIR)/ec_$(1).$(ec_start_name).log
endef

# The short fault campaign (60 operations) runs past the testbench's default
# watchdog
EC_PLUSARGS_fault_campaign := +max_cycles=40000000

$(foreach test,$(EC_TESTS),$(eval $(call ec_test_rule,$(test))))

# FULL EC FAULT CAMPAIGN
# 2,000 operations split over six processes with their own random streams,
# outside continuous integration (make -j6 ec-campaign); the merge fails
# under 99% reported or on any hang
EC_CAMPAIGN_OPS    := 2000
EC_CAMPAIGN_SHARDS := 6
EC_CAMPAIGN_DIR    := $(EC_DIR)/campaign
EC_CAMPAIGN_LOGS   := $(foreach shard,$(shell seq 0 $$(($(EC_CAMPAIGN_SHARDS) - 1))),\
                        $(EC_CAMPAIGN_DIR)/shard_$(shard).log)

$(EC_CAMPAIGN_DIR)/shard_%.log: FORCE
	@mkdir -p $(@D)
	@echo "run ec fault campaign shard $*"
	@$(SIM) -F $(EC_TB) $(SIM_TOP) tb_ec $(SIM_SEED) $(SEED) +seed=$(SEED) +test=fault_campaign \
	  +campaign_ops=$(EC_CAMPAIGN_OPS) +campaign_shard=$* +campaign_shards=$(EC_CAMPAIGN_SHARDS) \
	  +max_cycles=200000000 +verbose > $@ 2>&1; echo $$? > $@.rc

.PHONY: ec-campaign
ec-campaign: $(EC_CAMPAIGN_LOGS)
	$(PYTHON) dv/scripts/merge_campaign.py $^

# The multiplier's own bench, once plain and once from random multiplier contents
EC_MUL_LOG := $(EC_TEST_DIR)/unit_tb_ec_mul

$(EC_MUL_LOG).log: FORCE
	@mkdir -p $(dir $@)
	@echo "run ec unit mul"
	@$(SIM) -F dv/ec/unit/mul/tb_ec_mul.f $(SIM_TOP) tb_ec_mul $(SIM_SEED) $(SEED) \
	  > $@ 2>&1; echo $$? > $@.rc

$(EC_MUL_LOG).$(ec_start_name).log: FORCE
	@mkdir -p $(dir $@)
	@echo "run ec unit mul (random start $(ec_start_name))"
	@$(SIM) -F dv/ec/unit/mul/tb_ec_mul.f $(SIM_TOP) tb_ec_mul $(SIM_SEED) $(SEED) \
	  $(SIM_RANDOM)$(ec_start_seed) $(SIM_RANDOM_SCOPE) ond_ec_mul > $@ 2>&1; echo $$? > $@.rc

EC_UNIT_LOGS := $(EC_MUL_LOG).log $(EC_MUL_LOG).$(ec_start_name).log

# The committed program table and vector files must match what their
# generators write; the table's generator also runs every program on its
# instruction model against Python integers
.PHONY: ec-prog ec-vectors

ec-prog:
	@mkdir -p $(EC_DIR)/prog
	$(PYTHON) rtl/ec/gen_ec_rom.py --check --out $(EC_DIR)/prog/ond_ec_rom_pkg.sv \
	  --listing $(EC_DIR)/prog/listing.txt
	diff -q $(EC_DIR)/prog/ond_ec_rom_pkg.sv rtl/ec/ond_ec_rom_pkg.sv

ec-vectors:
	@rm -rf $(EC_DIR)/vectors
	$(PYTHON) dv/scripts/gen_ec_vectors.py --out $(EC_DIR)/vectors/ec
	$(PYTHON) dv/scripts/gen_ec_mul_vectors.py --out $(EC_DIR)/vectors/ec_mul
	diff -r -q $(EC_DIR)/vectors/ec dv/tests/cases/ec
	diff -r -q $(EC_DIR)/vectors/ec_mul dv/tests/cases/ec_mul

# A missing or empty test list fails, as a check that cannot run
ec-test: $(EC_LOGS) $(EC_UNIT_LOGS) ec-prog ec-vectors
	@test -n "$(EC_TESTS)" || { echo "no tests listed in $(EC_TEST_LIST)"; exit 1; }
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(EC_LOGS) $(EC_UNIT_LOGS)

ec-unit: $(EC_UNIT_LOGS)
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(EC_UNIT_LOGS)

# EC COVERAGE
# Line, branch and cover-point coverage of the elliptic-curve engine's tests
# and its multiplier bench, built with Verilator, outside continuous
# integration because these runs take hours in Verilator
EC_COVERAGE_DIR   := $(EC_DIR)/coverage
EC_COVERAGE_MODEL := $(EC_COVERAGE_DIR)/obj/tb_top
EC_COVERAGE_TESTS ?= outcomes invalid_points x25519_u_edges registers busy_access clear \
                     status_busy_done reset_busy entropy_stall backpressure abort_p256 \
                     abort_p384 abort_x25519 abort_phases_p256 abort_phases_x25519 fault_mul \
                     fault_mul_row fault_add fault_load fault_ecc fault_ecc_single \
                     fault_write_addr fault_sequencer fault_scalar fault_coherence \
                     fault_watchdog fault_entropy fault_operand_ecc fault_operand_single \
                     fault_f1_conversion fault_f2_data fault_f2_strobe fault_f5_accept \
                     fault_retry fault_read_addr

# The vector lists, random operations, result_words, targets and the campaign
# are left out, because in Verilator each of them runs several times as long
# as the tests above, with the same commands on more operands. The model's
# self-test drives nothing into the RTL.

$(EC_COVERAGE_MODEL):
	@mkdir -p $(EC_COVERAGE_DIR)/runs
	@echo "build ec coverage model"
	@verilator $(COVERAGE_FLAGS) -F $(EC_TB) dv/scripts/coverage_main.cpp \
	  --top-module tb_ec --prefix Vtb_top -Mdir $(EC_COVERAGE_DIR)/obj -o tb_top \
	  > $(EC_COVERAGE_DIR)/build.log 2>&1 \
	  || { tail -20 $(EC_COVERAGE_DIR)/build.log; exit 1; }

define ec_coverage_rule
$(EC_COVERAGE_DIR)/runs/$(1).dat: $(EC_COVERAGE_MODEL)
	@echo "run ec coverage $(1)"
	@$(EC_COVERAGE_MODEL) +test=$(1) +seed=$(SEED) $(EC_COVERAGE_ARGS_$(1)) \
	  +verilator+coverage+file+$$@ > $(EC_COVERAGE_DIR)/runs/$(1).log 2>&1; \
	  echo "$$$$?" > $(EC_COVERAGE_DIR)/runs/$(1).log.rc
	@test -s $$@ || { echo "no coverage from ec $(1)"; exit 1; }
EC_COVERAGE_RUNS += $(EC_COVERAGE_DIR)/runs/$(1).dat
endef

$(foreach test,$(EC_COVERAGE_TESTS),$(eval $(call ec_coverage_rule,$(test))))

# The multiplier's bench alone puts edge operands and four products in flight
$(EC_COVERAGE_DIR)/runs/unit_tb_ec_mul.dat:
	@mkdir -p $(EC_COVERAGE_DIR)/runs
	@echo "build and run ec coverage tb_ec_mul"
	@verilator $(COVERAGE_FLAGS) -F dv/ec/unit/mul/tb_ec_mul.f dv/scripts/coverage_main.cpp \
	  --top-module tb_ec_mul --prefix Vtb_top -Mdir $(EC_COVERAGE_DIR)/tb_ec_mul -o tb_top \
	  > $(EC_COVERAGE_DIR)/tb_ec_mul.log 2>&1 \
	  || { tail -20 $(EC_COVERAGE_DIR)/tb_ec_mul.log; exit 1; }
	@$(EC_COVERAGE_DIR)/tb_ec_mul/tb_top +seed=$(SEED) +verilator+coverage+file+$@ \
	  > $(EC_COVERAGE_DIR)/runs/unit_tb_ec_mul.log 2>&1; \
	  echo "$$?" > $(EC_COVERAGE_DIR)/runs/unit_tb_ec_mul.log.rc
	@test -s $@ || { echo "no coverage from ec tb_ec_mul"; exit 1; }
EC_COVERAGE_RUNS += $(EC_COVERAGE_DIR)/runs/unit_tb_ec_mul.dat

.PHONY: ec-coverage

# A failing run still counts, but fails the target
ec-coverage:
	@rm -rf $(EC_COVERAGE_DIR)
	@$(MAKE) --no-print-directory $(EC_COVERAGE_RUNS)
	@status=0; for rc in $(EC_COVERAGE_DIR)/runs/*.rc; do \
	  test "$$(cat $$rc)" = 0 || { echo "failed: $${rc%.log.rc}"; status=1; }; \
	done; \
	verilator_coverage --write $(EC_COVERAGE_DIR)/merged.dat $(EC_COVERAGE_DIR)/runs/*.dat && \
	verilator_coverage --write-info $(EC_COVERAGE_DIR)/merged.info $(EC_COVERAGE_DIR)/merged.dat && \
	$(PYTHON) dv/ec/coverage_report.py --minimum $(COVERAGE_MIN) \
	  $(EC_COVERAGE_DIR)/merged.info $(EC_COVERAGE_DIR)/merged.dat || status=1; \
	exit $$status

# EC SYNTHESIS
ec-synth:
	@mkdir -p $(EC_SYNTH_DIR)
	$(SYNTH) $(SYNTH_SCRIPT) $(EC_TOP) $(EC_LIST) syn/ond_top.sdc \
	  $(EC_SYNTH_DIR) $(ASAP7_PLATFORM) $(EC_UNITS) > $(EC_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -20 $(EC_SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_SUMMARY) $(EC_SYNTH_DIR)/synth.log
	@cat $(EC_SYNTH_DIR)/results.rpt

# No endpoint may fail in the synthesis timing report
ec-synth-met: ec-synth
	$(SYNTH_MET) $(EC_SYNTH_DIR)/results.rpt

# EC PROOFS
# Hazard, write-back and release properties of the sequencer and checker with
# free units (formal/ec). prove and live run the stand-in program unbounded,
# program the generated table to the depth in ec.sby, cover the cover points.
# live takes about 12 minutes, so it runs outside continuous integration.
EC_FORMAL_TASKS := prove program cover live

.PHONY: ec-formal ec-formal-ci $(addprefix ec-formal-,$(EC_FORMAL_TASKS))

ec-formal: $(addprefix ec-formal-,$(EC_FORMAL_TASKS))

ec-formal-ci: ec-formal-prove ec-formal-program ec-formal-cover

$(addprefix ec-formal-,$(EC_FORMAL_TASKS)): ec-formal-%:
	sby -f -d $(BUILD_DIR)/formal/ec_$* formal/ec/ec.sby $*

