# Cornettin-MBIST: lint, elaboration check, tests, synthesis and mutants

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

NPROC ?= $(shell nproc)
BUILD_DIR ?= build
SEED ?= 1
TEST_TIMEOUT ?= 1800
BUILD_TIMEOUT ?= 2400
TEST_JOBS ?= $(NPROC)
TESTS ?= dv/*/tests.txt

# Shipped builds: top module and file list of each
BUILDS := factory field
factory_TOP := cnm_mbist_factory
factory_FILES := rtl/factory.f
field_TOP := cnm_mbist_field
field_FILES := rtl/field.f

# Logic outside the SRAM macros, as a share of the protected arrays' macros
factory_AREA_TARGET := 0.025
field_AREA_TARGET := 0.05

# OpenROAD-flow-scripts with the ASAP7 platform files that synthesis and
# layout read. CI starts from an empty environment, so a default is given.
export FLOW_HOME ?= /opt/orfs/flow

MACRO_DECLS := syn/cnm_macros.sv
VLT_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f

include tools/tools.mk

# Every model compiles the same Verilator runtime, so a compiler cache in
# the build folder does that once per run
OBJCACHE := $(shell command -v ccache)
export CCACHE_DIR := $(abspath $(BUILD_DIR))/ccache

# Verilator for the test runner; the runner fills the braces. Every model
# counts line, branch and cover-property hits of the RTL, so the test runs
# give the coverage data. The model's make is called here, not by
# Verilator's --build, which passes -j 1 and so would compile one file at a
# time; this make takes its compile slots from the runner's jobserver.
# A model of less than VLT_ONE_UNIT_BYTES of C++ is compiled as one unit,
# which took 8 to 60% less compute than file by file here, because every file
# loads a precompiled header of about 100 MB. The top-level models stay file
# by file, where one unit would be slower and could use one slot only.
VLT_COVERAGE := dv/coverage/rtl_only.vlt
VLT_ONE_UNIT_BYTES := 16000000
export VLT_BUILD_CMD := verilator --cc --exe --main --timing --assert -Wno-fatal \
  -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  --coverage-line --coverage-user $(VLT_COVERAGE) \
  -f {filelist} {cover} --top-module {top} -Mdir {mdir} -o vsim \
  && $(MAKE) -C {mdir} -f V{top}.mk \
  $$(test $$(cat {mdir}/*.cpp | wc -c) -lt $(VLT_ONE_UNIT_BYTES) && echo VM_PARALLEL_BUILDS=0) \
  OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(OBJCACHE)
export VLT_RUN_CMD := {mdir}/vsim +verilator+rand+reset+2 \
  +verilator+seed+{seed} +verilator+coverage+file+{coverage} {plusargs}

# Cover points of the test plan, bound into every test that holds their unit
COVER_SOURCES := $(sort $(wildcard dv/coverage/cnm_cover_*.sv))
TEST_TIMES := dv/test_times.tsv

.PHONY: all check-tools lint elab test regress coverage poweron repair-maps repair-beyond synth mutants mutants-draw clean \
  $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

check-tools:
	@for tool in verilator verilator_coverage slang python3 shuf $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Lint: Verilator and slang on each build, waivers in rtl/lint
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	verilator -Wall --lint-only $(VLT_WAIVERS) -f $($*_FILES) $(MACRO_DECLS) \
	  --top-module $($*_TOP) 2>&1 | tee $(BUILD_DIR)/lint/$*.verilator.log
	slang -q -f $(SLANG_WAIVERS) -f $($*_FILES) $(MACRO_DECLS) \
	  --top $($*_TOP) 2>&1 | tee $(BUILD_DIR)/lint/$*.slang.log

# Elaboration check of each build by synthesis
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@if $(call ELAB_CMD,$($*_TOP),$($*_FILES),$(MACRO_DECLS),$(BUILD_DIR)/elab/$*.log); then \
	  echo "elab $*: clean"; \
	else \
	  echo "elab $*: refused, see $(BUILD_DIR)/elab/$*.log"; exit 1; \
	fi

# Unit and top-level tests of dv/*/tests.txt
TEST_DIR ?= $(BUILD_DIR)/test

test:
	python3 scripts/run_tests.py --tests '$(TESTS)' --build $(TEST_DIR) \
	  --jobs $(TEST_JOBS) --seed $(SEED) --timeout $(TEST_TIMEOUT) \
	  --build-timeout $(BUILD_TIMEOUT) --results $(TEST_DIR)/results.tsv \
	  $(addprefix --extra-source ,$(COVER_SOURCES)) --times $(TEST_TIMES)

# The full list: the tests of CI and the long runs of dv/*/regress.txt that
# CI leaves out
regress:
	$(MAKE) --no-print-directory test TESTS='dv/*/tests.txt dv/*/regress.txt' \
	  TEST_DIR=$(BUILD_DIR)/regress

# Line and branch coverage of rtl/ and the test plan's cover points, from
# the Verilator runs of make test
coverage:
	python3 dv/coverage/coverage.py --build $(BUILD_DIR)/test --out $(BUILD_DIR)/coverage

# CI runs its checks under one make, so that the test runner, the model
# builds and the other checks share one jobserver of NPROC slots. Each check
# leaves its log and exit status in the ci folder, and coverage waits for
# the tests.
CI_CHECKS := test mutants formal lint elab coverage
CI_DIR := $(BUILD_DIR)/ci
CI_ARGS_mutants := TEST_JOBS=2
CI_ARGS_formal := FORMAL_JOBS=1

.PHONY: ci $(addprefix ci-,$(CI_CHECKS))

ci: $(addprefix ci-,$(CI_CHECKS))

$(addprefix ci-,$(CI_CHECKS)): ci-%:
	@mkdir -p $(CI_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* $(CI_ARGS_$*) > $(CI_DIR)/$*.log 2>&1; \
	echo "$$? $$(( $$(date +%s) - start ))" > $(CI_DIR)/$*.status

ci-coverage: ci-test

# Measured targets: power-on cycles at budget 16 with two fault
# populations, and the 10,000 seeded fault maps of the analysis
poweron:
	python3 scripts/run_tests.py --tests 'dv/top/tests.txt dv/top/regress.txt' --build $(BUILD_DIR)/poweron \
	  --jobs $(TEST_JOBS) --seed $(SEED) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
	  --only top_poweron_cycles --only top_poweron_cycles_column --only top_poweron_cycles_lbist \
  --only spare_poweron_cycles

repair-maps:
	python3 scripts/run_tests.py --tests 'dv/ra/tests.txt' --build $(BUILD_DIR)/repair-maps \
	  --jobs $(TEST_JOBS) --seed $(SEED) --timeout $(TEST_TIMEOUT) --only ra_random_full

# Maps beyond an array's spares that the pair's spare takes, through the
# power-on flow of the factory top level (shares the power-on model)
repair-beyond:
	python3 scripts/run_tests.py --tests 'dv/top/repair_tests.txt' --build $(BUILD_DIR)/poweron \
	  --jobs $(TEST_JOBS) --seed $(SEED) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT)

# Full-size synthesis of one build at the slow corner (BUILD=factory or field)
BUILD ?= factory
SYNTH_DIR := $(BUILD_DIR)/synth$(if $(filter-out factory,$(BUILD)),-$(BUILD))

synth:
	@mkdir -p $(SYNTH_DIR)
	$(call SYNTH_CMD,$($(BUILD)_TOP),$($(BUILD)_FILES),syn/$($(BUILD)_TOP).sdc,$(SYNTH_DIR)) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	python3 scripts/synth_summary.py $(SYNTH_DIR) $($(BUILD)_AREA_TARGET)

# Mutants: each row of the table applied to a copy of rtl/ and run against its test.
# A row's test may sit in regress.txt, as chain_top does. Its baseline run on
# the unchanged RTL must pass, so CI still runs it once.
MUTANT_TABLE ?= dv/mutants/mutants.tsv

mutants:
	python3 dv/mutants/run_mutants.py --table $(MUTANT_TABLE) \
	  --build $(BUILD_DIR)/mutants --seed $(SEED) --timeout $(TEST_TIMEOUT) \
	  --tests 'dv/*/tests.txt dv/*/regress.txt' --jobs $(TEST_JOBS) $(MUTANT_ARGS)

mutants-draw:
	python3 dv/mutants/draw_mutants.py --operators dv/mutants/operators.tsv \
	  --out $(MUTANT_TABLE) --source $(BUILD_DIR)/mutants/random-source.bin

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/test $(BUILD_DIR)/coverage \
	  $(BUILD_DIR)/synth $(BUILD_DIR)/mutants

# Murphi models of the way lock and the online bank port, run outside CI
MODELS := cnm_waylock cnm_online_port
MODEL_TIMEOUT ?= 300

.PHONY: model

model:
	@for tool in rumur cc timeout; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@mkdir -p $(BUILD_DIR)/model
	@failed=0; \
	for name in $(MODELS); do \
	  out=$(BUILD_DIR)/model/$$name; \
	  rumur --threads 1 --output $$out.c dv/model/$$name.m \
	    && cc -O2 -mcx16 -o $$out $$out.c -lpthread \
	    && timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 \
	    && grep -q 'No error found' $$out.log \
	    && echo "PASS $$name: $$(grep -E 'states, .* rules fired' $$out.log | sed 's/^[[:space:]]*//')" \
	    || { echo "FAIL $$name, see $$out.log"; failed=1; }; \
	done; \
	exit $$failed

# Largest number of cycles that online test adds to a snoop, from the
# top-level test that fails above the limit
.PHONY: snoop-latency

snoop-latency:
	@python3 scripts/run_tests.py --tests 'dv/field/tests.txt' --build $(BUILD_DIR)/snoop-latency \
	  --jobs 1 --seed $(SEED) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
	  --sims verilator --only online_snoop_latency; \
	status=$$?; \
	grep -h '^snoop-latency:' $(BUILD_DIR)/snoop-latency/online_snoop_latency/verilator.log \
	  || { echo "snoop-latency: no figure, the test did not get that far"; status=1; }; \
	exit $$status

# Formal proofs of dv/formal by SymbiYosys. Each proof runs its base case and
# induction step as two processes, so one proof at a time keeps to two cores.
FORMAL_JOBS ?= 1
FORMAL_TIMEOUT ?= 600

.PHONY: formal

formal:
	python3 dv/formal/run_formal.py --build $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT)

# Stuck-at fault grading of the logic BIST on the cache controller model's
# gate netlist, outside CI. LBIST_FAULTS_ARGS=--write-sample draws the CI
# sample of dv/lbist/fault_sample.tsv again from this grading.
.PHONY: lbist-faults

lbist-faults:
	python3 scripts/lbist_faults.py --build $(BUILD_DIR)/faults --jobs $(NPROC) $(LBIST_FAULTS_ARGS)

# Online test of all 128 data arrays, for a release
.PHONY: online-all

online-all:
	python3 scripts/run_tests.py --tests 'dv/field/release_tests.txt' --build $(BUILD_DIR)/online-all \
	  --jobs $(TEST_JOBS) --seed $(SEED) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
	  --results $(BUILD_DIR)/online-all/results.tsv

# Release sign-off, outside CI: layout of each block, equivalence of its
# routed netlist, and a gate-level test of each build's synthesized netlist.
# The builds are past what one layout run takes, so the bank pair (with its
# collars and macros) and the central units are laid out as blocks of their
# own, from one config and one set of constraints in pnr/.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/block.sdc

# Blocks: top module, parameters and file list of each. The bank ports are
# laid out inside the bank pairs, which hold two of them whole with the
# core's clock timing at their ports.
PNR_BLOCKS ?= ra fail_lanes sched march repair_dist fuse_ctrl \
  tap tck_cdc regs_factory regs_field result_file online online_port recorder apb reg_arb \
  lbist ret_ctrl pair_factory pair_field
ra_BLOCK := cnm_ra - rtl/factory.f
fail_lanes_BLOCK := cnm_fail_lanes - rtl/factory.f
sched_BLOCK := cnm_sched - rtl/factory.f
march_BLOCK := cnm_march - rtl/factory.f
repair_dist_BLOCK := cnm_repair_dist - rtl/factory.f
fuse_ctrl_BLOCK := cnm_fuse_ctrl - rtl/factory.f
tap_BLOCK := cnm_tap - rtl/factory.f
tck_cdc_BLOCK := cnm_tck_cdc - rtl/factory.f
regs_factory_BLOCK := cnm_regs BUILD=0 rtl/factory.f
regs_field_BLOCK := cnm_regs BUILD=1 rtl/field.f
result_file_BLOCK := cnm_result_file - rtl/factory.f
online_BLOCK := cnm_online - rtl/field.f
online_port_BLOCK := cnm_online_port BANK=0 rtl/field.f
recorder_BLOCK := cnm_recorder - rtl/field.f
apb_BLOCK := cnm_apb - rtl/field.f
reg_arb_BLOCK := cnm_reg_arb - rtl/field.f
lbist_BLOCK := cnm_lbist - rtl/field.f
ret_ctrl_BLOCK := cnm_ret_ctrl BUILD=1 rtl/field.f
# Bank pair 0 with its shared spare array, and its online ports in the
# field build
pair_factory_BLOCK := cnm_bank_pair PAIR=0,FIELD=0 rtl/factory.f
pair_field_BLOCK := cnm_bank_pair PAIR=0,FIELD=1 rtl/field.f
# The pairs take the core's clock tree at their ports, which the other
# blocks' constraints leave out
pair_factory_SDC := pnr/pair.sdc
pair_field_SDC := pnr/pair.sdc

block_top = $(word 1,$($(1)_BLOCK))
block_params = $(word 2,$($(1)_BLOCK))
block_files = $(word 3,$($(1)_BLOCK))
block_sdc = $(or $($(1)_SDC),$(PNR_SDC))
# Sources of a file list, with the synthesis views of syn/ in place of
# same-named files
block_sources = $(foreach file,$(shell grep -v '^ *//' $(call block_files,$(1))), \
  $(if $(wildcard syn/$(notdir $(file))),syn/$(notdir $(file)),$(file)))
block_clocks = $(if $(filter cnm_tap,$(call block_top,$(1))),i_tck, \
  $(if $(filter cnm_tck_cdc,$(call block_top,$(1))),i_clk i_tck,i_clk))

.PHONY: pnr pnr-figures equivalence gls $(addprefix pnr-,$(PNR_BLOCKS)) \
  $(addprefix equivalence-,$(PNR_BLOCKS)) gls-factory gls-field

pnr:
	@failed=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || failed=1; \
	done; \
	$(MAKE) --no-print-directory pnr-figures || failed=1; \
	exit $$failed

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "layout $*: synthesis"
	$(call BLOCK_SYNTH_CMD,$(call block_top,$*),$(call block_params,$*),$(call block_files,$*),$(call block_sdc,$*),$(PNR_DIR)/$*/synth) \
	  > $(PNR_DIR)/$*/synth.log 2>&1
	@echo "layout $*: flow"
	/usr/bin/time -f '%e' -o $(PNR_DIR)/$*/flow.seconds \
	  bash -c '$(call LAYOUT_CMD,$(PNR_CONFIG),$*,$(call block_top,$*),$(abspath $(PNR_DIR)/$*/synth),$(abspath $(PNR_DIR)/$*/flow),$(call block_sdc,$*))' \
	  > $(PNR_DIR)/$*/flow.log 2>&1

pnr-figures:
	python3 scripts/pnr_figures.py $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block))

# A whole build in one run of the stock flow, outside make pnr, from the same
# config and constraints, with the macros placed by the flow's macro placer.
# The flow is stopped after WHOLE_TIMEOUT seconds of wall-clock time.
WHOLE_BLOCKS := whole_factory whole_field
whole_factory_BLOCK := cnm_mbist_factory - rtl/factory.f
whole_field_BLOCK := cnm_mbist_field - rtl/field.f
WHOLE_TIMEOUT ?= 3600

.PHONY: $(addprefix pnr-,$(WHOLE_BLOCKS))

$(addprefix pnr-,$(WHOLE_BLOCKS)): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	@echo "layout $*: synthesis"
	$(call BLOCK_SYNTH_CMD,$(call block_top,$*),$(call block_params,$*),$(call block_files,$*),$(PNR_SDC),$(PNR_DIR)/$*/synth) \
	  > $(PNR_DIR)/$*/synth.log 2>&1
	@echo "layout $*: flow, at most $(WHOLE_TIMEOUT) s"
	/usr/bin/time -f '%e' -o $(PNR_DIR)/$*/flow.seconds \
	  timeout $(WHOLE_TIMEOUT) bash -c '$(call LAYOUT_CMD,$(PNR_CONFIG),$*,$(call block_top,$*),$(abspath $(PNR_DIR)/$*/synth),$(abspath $(PNR_DIR)/$*/flow),$(PNR_SDC))' \
	  > $(PNR_DIR)/$*/flow.log 2>&1
	python3 scripts/pnr_figures.py $(PNR_DIR)/$*

equivalence:
	@failed=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory equivalence-$$block || failed=1; \
	done; \
	exit $$failed

$(addprefix equivalence-,$(PNR_BLOCKS)): equivalence-%:
	@if ( $(call EQ_CMD,$(call block_top,$*),$(call block_params,$*),$(abspath $(call block_sources,$*)),$(PNR_DIR)/$*/equivalence,$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/synth/stages,$(call block_clocks,$*)) ); then \
	  echo "PASS equivalence $*"; \
	else \
	  echo "FAIL equivalence $*, see $(PNR_DIR)/$*/equivalence/check.log"; exit 1; \
	fi

# Gate-level tests on the full-size netlists of make synth. The field netlist
# also runs the logic BIST sessions of field_lbist_apb, which write their
# settings through the APB, because the netlist keeps the top's default
# LBIST_* parameters, and field_spare_fused, whose fused maps send traffic
# through the shared spare arrays.
gls: gls-factory gls-field

gls-factory:
	$(MAKE) --no-print-directory synth BUILD=factory SYNTH_THREADS=$(PNR_THREADS)
	@mkdir -p $(PNR_DIR)/gls
	@if $(call GLS_CMD,dv/gls/factory.f,$(BUILD_DIR)/synth/netlist.v,tb_factory,+TEST=top_main_short +SHORT +SEED=1,$(PNR_DIR)/gls/factory.log) \
	  && grep -q '^PASS top_main_short' $(PNR_DIR)/gls/factory.log; then \
	  echo "PASS gate-level factory top_main_short"; \
	else \
	  echo "FAIL gate-level factory top_main_short, see $(PNR_DIR)/gls/factory.log"; exit 1; \
	fi

gls-field:
	$(MAKE) --no-print-directory synth BUILD=field SYNTH_THREADS=$(PNR_THREADS)
	@mkdir -p $(PNR_DIR)/gls
	@failed=0; \
	if $(call GLS_CMD,dv/gls/field.f,$(BUILD_DIR)/synth-field/netlist.v,tb_field,+TEST=field_regs,$(PNR_DIR)/gls/field.log) \
	  && grep -q '^PASS field_regs' $(PNR_DIR)/gls/field.log; then \
	  echo "PASS gate-level field field_regs"; \
	else \
	  echo "FAIL gate-level field field_regs, see $(PNR_DIR)/gls/field.log"; failed=1; \
	fi; \
	if $(call GLS_CMD,dv/gls/field.f,$(BUILD_DIR)/synth-field/netlist.v,tb_field,+TEST=field_lbist_apb,$(PNR_DIR)/gls/field_lbist.log) \
	  && grep -q '^PASS field_lbist_apb' $(PNR_DIR)/gls/field_lbist.log; then \
	  echo "PASS gate-level field field_lbist_apb"; \
	else \
	  echo "FAIL gate-level field field_lbist_apb, see $(PNR_DIR)/gls/field_lbist.log"; failed=1; \
	fi; \
	if $(call GLS_CMD,dv/gls/field.f,$(BUILD_DIR)/synth-field/netlist.v,tb_field,+TEST=field_spare_fused,$(PNR_DIR)/gls/field_spare.log) \
	  && grep -q '^PASS field_spare_fused' $(PNR_DIR)/gls/field_spare.log; then \
	  echo "PASS gate-level field field_spare_fused"; \
	else \
	  echo "FAIL gate-level field field_spare_fused, see $(PNR_DIR)/gls/field_spare.log"; failed=1; \
	fi; \
	exit $$failed
