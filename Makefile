# Ondangwa-NTT build and test targets

BUILDS     := small large
BUILD_DIR  := build
TEST_DIR   := $(BUILD_DIR)/test
PYTHON     ?= python3
SEED       ?= 1

include tools/flow.mk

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
                   fault_escape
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

# What continuous integration runs
ci: tools-present
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) formal
	$(MAKE) coverage
	$(MAKE) mutants

# LINT
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -F rtl/ond_$*.f -F rtl/ond_macros.f --top-module ond_top
	slang -F rtl/ond_$*.f -F rtl/ond_macros.f --top ond_top

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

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

test: $(UNIT_LOGS) $(TOP_LOGS) $(START_LOGS) vectors
	@$(PYTHON) dv/scripts/summarize.py dv/known_issues.txt $(UNIT_LOGS) $(TOP_LOGS) $(START_LOGS)

# The committed vector files must match what their generator writes
vectors:
	@mkdir -p $(BUILD_DIR)/vectors
	$(PYTHON) dv/scripts/gen_vectors.py --out $(BUILD_DIR)/vectors
	diff -r -q $(BUILD_DIR)/vectors dv/tests/cases

# COVERAGE
# Line, branch and cover-point coverage of the top-level tests, built with Verilator
COVERAGE_DIR   := $(BUILD_DIR)/coverage
COVERAGE_MIN   ?= 90
COVERAGE_TESTS ?= param_and_multiply roundtrip target_multiply target_busy descriptor_errors \
                  widths pointwise bus_errors reset_traffic rings registers backpressure \
                  random_jobs resident_ops flow_control ring_errors store_fault_retry \
                  load_error_slot prefetch_discard reset_idle reset_busy record_write_error \
                  store_error_other_ring two_sets cpl_ring_full fetch_error
COVERAGE_FLAGS := --cc --exe --build --timing --assert --coverage-line --coverage-user \
                  -Wno-fatal -Wno-lint -Wno-style -j 2

.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_DIR)
	@for build in $(BUILDS); do \
	  mkdir -p $(COVERAGE_DIR)/$$build/runs; \
	  echo "build coverage model ($$build)"; \
	  verilator $(COVERAGE_FLAGS) -F dv/tb/tb_$$build.f dv/scripts/coverage_main.cpp \
	    --top-module tb_top -Mdir $(COVERAGE_DIR)/$$build/obj -o tb_top \
	    > $(COVERAGE_DIR)/$$build/build.log 2>&1 \
	    || { tail -20 $(COVERAGE_DIR)/$$build/build.log; exit 1; }; \
	  for test in $(COVERAGE_TESTS); do \
	    run=$(COVERAGE_DIR)/$$build/runs/$$test; \
	    $(COVERAGE_DIR)/$$build/obj/tb_top +test=$$test +seed=$(SEED) \
	      +verilator+coverage+file+$$run.dat > $$run.log 2>&1; \
	    echo "$$?" > $$run.log.rc; \
	    test -s $$run.dat || { echo "no coverage from $$build $$test"; exit 1; }; \
	  done; \
	done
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

# LAYOUT
# One unit at a time, synthesized alone (make pnr PNR_BUILD=small PNR_UNIT=ond_twiddle)
PNR_BUILD ?= small
PNR_UNIT  ?= ond_bfly_array
PNR_DIR   := $(BUILD_DIR)/pnr/$(PNR_BUILD)/$(PNR_UNIT)
NUM_CORES ?= $(shell nproc)

pnr:
	@mkdir -p $(PNR_DIR)/synth
	$(SYNTH) $(SYNTH_SCRIPT) $(PNR_UNIT) rtl/ond_$(PNR_BUILD).f \
	  syn/ond_top.sdc $(PNR_DIR)/synth $(ASAP7_PLATFORM) > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/synth/synth.log; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  DESIGN_NAME=$(PNR_UNIT) FLOW_VARIANT=$(PNR_BUILD) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/synth/$(PNR_UNIT).v \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES)

# MUTANTS
# Planted one-line faults, each applied to a copy of the tree (dv/mutants)
mutants:
	$(PYTHON) dv/mutants/run.py

# FORMAL
# Bounded proof of the ring manager (depth in ring.sby) and its cover points
formal:
	sby -f -d $(BUILD_DIR)/formal/ring_bmc formal/ring/ring.sby bmc
	sby -f -d $(BUILD_DIR)/formal/ring_cover formal/ring/ring.sby cover

clean:
	rm -rf $(BUILD_DIR)

FORCE:
