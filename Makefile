# Tests plug in without edits here. Unit tests live in dv/unit/<unit>/unit.mk
# and top-level tests in dv/tests.mk. Each file appends its test names to
# UNIT_TESTS or TOP_TESTS and sets, for a test NAME:
#
#   NAME_TOP      testbench top module, or several tops
#   NAME_FILES    .f lists (read with -f, paths from the repository root) and
#                 sources: RTL, testbench, checkers and their bind files
#   NAME_SEEDS    fixed seeds, positive integers, one run each
#   NAME_PARAMS   parameter overrides on the testbench top, as P=V (optional)
#   NAME_DEFINES  macro definitions, as D or D=V (optional)
#   NAME_PLUSARGS run-time options, as WORD or WORD=V, given as +WORD (optional)
#   NAME_BINARY   the Verilator binary that the test shares with others; its
#                 own _TOP, _FILES, _PARAMS and _DEFINES build it (optional,
#                 by default every test has a binary of its own)
#   NAME_RANDOM_INIT  a module whose instances start from a random two-state
#                 value drawn from the seed, instead of unknown (optional)
#
# Tests appended to LONG_TESTS run only by name, never in make test.
#
# A run passes when the simulator exits 0 within SIM_TIMEOUT seconds and the
# last line it prints is "TEST PASSED". A time-out is a failure. A test that
# is appended to KNOWN_FAILING, with its reason in a comment, still runs and
# is reported, but does not fail the target. The wall time of each run, and
# of each Verilator build, is left in seconds beside its log.
#
#   make lint test elab           what CI runs
#   make -j2 formal               the SymbiYosys proofs of dv/formal
#   make mutant-proofs            the equivalence proofs of surviving mutants
#   make test-NAME [SEED=n]       one test, on all its seeds or on one
#   make vtest-NAME [SEED=n]      the same testbench under Verilator
#   make vtest                    every test under Verilator
#   make coverage                 line and branch coverage of the unit tests
#                                 and the small builds under Verilator,
#                                 checked against dv/coverage/exclusions.txt,
#                                 and the cover points of make test
#   make coverage-models          the Verilator coverage models alone
#   make BUILD_DIR=build/x ...    another output folder
#   make pnr gls                  the release flow, outside CI
#
# The builds of dsc_top are rtl/build_<name>.f, which hold the source list
# and the parameter overrides of that build.
#
# ADDING A TOP-LEVEL TEST
# A test is a file dv/tests/test_<file>.sv holding the module test_<file>.
# Its main initial block starts with the selection, so that all tests of a
# build share one Verilator binary and +test=<file> picks one at run time:
#
#   module test_<file>;
#     initial if (tb_dsc_top.selected("<file>")) begin
#       ...
#     end
#   endmodule
#
# It is registered in dv/tests.mk with
#   $(eval $(call top_test,NAME,BUILD,<file>,SEEDS,PLUSARGS))
# and NAME appended to TOP_TESTS. PLUSARGS may set variant=N, which the test
# reads as tb_dsc_top.variant, and frames=N or watchdog=N (cycles).
# A test written as "module dsc_test" with "initial begin" and parameter
# VARIANT is converted by renaming the module, starting the initial block
# as above, reading tb_dsc_top.variant for tb_dsc_top.VARIANT and giving
# VARIANT=N, FRAMES=N and WATCHDOG=N as variant=N, frames=N, watchdog=N.

BUILD_DIR ?= build
SIM_TIMEOUT ?= 600
# The coverage build of the default top took about 15 minutes on a loaded
# machine, so a Verilator build may take up to 40 before it counts as failed.
VSIM_BUILD_TIMEOUT ?= 2400
SEED ?=
TOP := dsc_top
BUILDS := default small small4

include tools/tools.mk
include tools/synth.mk
include tools/layout.mk

UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAILING :=
LONG_TESTS :=
NO_COVERAGE_TESTS :=
include $(sort $(wildcard dv/unit/*/unit.mk))
include dv/tests.mk

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)
# The order in which make test and make coverage start the runs: the
# top-level tests by build, the default build first because its runs and its
# Verilator build are the longest, then any other top-level test, then the
# unit tests.
BUILD_TESTS := $(filter $(TOP_TESTS),$(foreach b,$(BUILDS),$(TOP_TESTS_$(b))))
ORDERED_TESTS := $(BUILD_TESTS) $(filter-out $(BUILD_TESTS),$(TOP_TESTS)) $(UNIT_TESTS)
MODEL_LIST := dv/models/models.f
MACRO_MODELS := $(sort $(basename $(notdir $(wildcard dv/models/*.v))))

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_LINT_FLAGS := --lint-only -Wall
SLANG_LINT_FLAGS := -Wextra -Werror
# --binary without its --build: make compiles the model itself, as a job of
# the make that runs the targets, so the C++ files of one model compile on
# every core that is free and no more (make -j N).
VSIM_FLAGS ?= --cc --exe --main --timing --assert --x-assign unique --x-initial unique -Wno-fatal
VSIM_BUILD_FLAGS ?=
VSIM_MAKE_FLAGS ?= OPT_FAST=-O0 VM_PARALLEL_BUILDS=0
# For a testbench that runs long: the model optimized, in pieces that compile
# in parallel, and the initial-block coroutines of the tests without
# optimization (dv/tb/verilator.mk)
VSIM_OPT_BUILD_FLAGS := --output-groups 0
VSIM_MAKE = $(MAKE)
VSIM_OPT_MAKE_FLAGS := OPT_FAST=-O1 --file=$(abspath dv/tb/verilator.mk)
# A unit testbench whose own initial blocks do most of the work, such as the
# register model with its associative arrays, has those optimized too.
VSIM_OPT_ALL_MAKE_FLAGS := OPT_FAST=-O1
CCACHE ?= $(shell command -v ccache)
VSIM_RUN_FLAGS ?= +verilator+rand+reset+2 +verilator+quiet
VSIM_TRAILER := ^- .*: Verilog [$$]finish$$
VCOV_FLAGS ?= --coverage-line dv/coverage/coverage.vlt
PYTHON ?= python3

.PHONY: all lint elab synth pnr pnr-units gls test vtest coverage coverage-models mutants mutant-proofs build-check formal formal-tools tools-check versions clean FORCE
.SECONDEXPANSION:

all: lint test elab

# HELPERS
file_args = +incdir+dv/checkers $(foreach f,$(1),$(if $(filter %.f,$(f)),-f $(f),$(f)))
seeds_of = $(or $(SEED),$($(1)_SEEDS),none)
run_results = $(foreach t,$(2),$(foreach s,$(call seeds_of,$(t)),$(BUILD_DIR)/$(1)/$(t)/seed$(s)/result))
coverage_results = $(foreach t,$(1),$(foreach s,$(or $(SEED),$($(t)_COVERAGE_SEEDS),$($(t)_SEEDS),none),$(BUILD_DIR)/vcov/$(t)/seed$(s)/result))
stem_test = $(word 1,$(subst /, ,$(1)))
stem_seed = $(patsubst seed%,%,$(word 2,$(subst /, ,$(1))))
binary_of = $(or $($(1)_BINARY),$(1))

# $(call judge,test,seed,run folder,command,trailer pattern)
# Lines matching the trailer pattern, which the simulator itself prints after
# $finish, are skipped when the last line is read.
define judge
mkdir -p $(3); \
if [ "$(2)" = none ]; then \
  status="FAIL (no seeds)"; \
elif [ -z "$($(1)_TOP)" ]; then \
  status="FAIL (no top)"; \
else \
  rc=0; begin=$$(date +%s); timeout $(SIM_TIMEOUT) $(4) > $(3)/run.log 2>&1 || rc=$$?; \
  echo $$(( $$(date +%s) - begin )) > $(3)/seconds; \
  last=$$(grep -v -e '^[[:space:]]*$$' $(if $(5),-e '$(5)') $(3)/run.log | tail -n 1); \
  if [ $$rc -eq 124 ]; then status="FAIL (time-out after $(SIM_TIMEOUT) s)"; \
  elif [ $$rc -ne 0 ]; then status="FAIL (exit $$rc)"; \
  elif [ "$$last" != "TEST PASSED" ]; then status="FAIL (no TEST PASSED line)"; \
  else status=PASS; fi; \
fi; \
case "$$status" in FAIL*) \
  if [ -n "$(filter $(1),$(KNOWN_FAILING))" ]; then status="KNOWN $${status#FAIL }"; fi;; esac; \
echo "$$status $(1) seed=$(2) $(3)/run.log" | tee $(3)/result
endef

# $(call summarize,result files)
define summarize
passed=0; failed=0; known=0; \
for result in $(1); do \
  case "$$(cut -d' ' -f1 $$result)" in \
    PASS) passed=$$((passed + 1));; \
    KNOWN) known=$$((known + 1));; \
    *) failed=$$((failed + 1));; \
  esac; \
done; \
if [ $$known -gt 0 ]; then echo "$$known known failures (KNOWN_FAILING)"; fi; \
echo "$$passed passed, $$failed failed"; \
[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]
endef

# LINT
lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint-verilator-%: FORCE
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(TOP) rtl/lint_waivers.vlt \
	  -f rtl/build_$*.f -f $(MODEL_LIST)

lint-slang-%: FORCE
	$(SLANG) $(SLANG_LINT_FLAGS) --top $(TOP) -f rtl/lint_waivers_slang.f \
	  -f rtl/build_$*.f -f $(MODEL_LIST)

# BUILD CHECK
# Errors only, on the default build: a mutant that fails here does not build.
# build-check-UNIT elaborates one unit alone, at its default parameters,
# which are those of the default build, in a quarter of the time.
build-check: FORCE
	$(VERILATOR) --lint-only -Wno-fatal --top-module $(TOP) rtl/lint_waivers.vlt \
	  -f rtl/build_default.f -f $(MODEL_LIST)

build-check-%: FORCE
	$(VERILATOR) --lint-only -Wno-fatal --top-module $* rtl/lint_waivers.vlt \
	  -f rtl/dsc.f -f $(MODEL_LIST)

# The seeds of a test, one line
seeds-%: FORCE
	@echo $(call seeds_of,$*)

# MUTANTS
# Each row of dv/mutants/mutants.tsv is applied to a copy of the sources and
# testbench, which must pass build-check of its unit, and run against its
# test, seed by seed up to the first seed that kills it; the table's header
# says more. Rows run MUTANT_JOBS at a time, longest first by the seconds of
# the last run (results.tsv). MUTANT_IDS=m43,m44 runs only those rows.
MUTANT_JOBS ?= 2

mutants: FORCE
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS) --timeout $(SIM_TIMEOUT) \
	  --build $(abspath $(BUILD_DIR))/mutants \
	  $(if $(MUTANT_IDS),--only $(MUTANT_IDS))

# Survivors taken to a proof. Each joins the original and the mutated unit and
# proves them equal by k-induction. A proof that does not close, or that runs
# past MUTANT_PROOF_TIMEOUT seconds (an hour by default), fails. Each
# proof is one solver process, MUTANT_JOBS at a time, the longest first.
mutant-proofs: formal-tools
	python3 dv/mutants/prove.py --jobs $(MUTANT_JOBS) --build $(abspath $(BUILD_DIR))/mutant-proofs

# ELABORATION
elab: $(foreach b,$(BUILDS),elab-$(b))

elab-%: FORCE
	$(call elab_command,$(TOP),-f rtl/build_$*.f -f $(MODEL_LIST),$(MACRO_MODELS))

# SYNTHESIS
synth: synth-default

synth-%: FORCE
	$(call synth_command,$(if $(filter $*,$(BUILDS)),$(TOP),$*),$(if $(filter $*,$(BUILDS)),-f rtl/build_$*.f,-f rtl/dsc.f),$(BUILD_DIR)/synth/$*,$(MACRO_MODELS))

# PLACE AND ROUTE
# The default build is about 390,000 cells, so the small four-wavelength
# build is laid out whole, and the units that the small builds shrink most
# are laid out alone at their default parameters, those of the default build.
# Both take the same config and constraints, and make synth still synthesizes
# and times the whole default build. A NAME of pnr-NAME is a build or a unit.
# The layout's timing decides, so a miss by the synthesis estimate is only
# reported here. Each step can be rerun alone on the files of the one before.
PNR_BUILDS := small4
PNR_UNITS := dsc_predictor dsc_ledger dsc_splitter dsc_packer
PNR_PERIOD := 1876
PNR_DIR := $(BUILD_DIR)/pnr
pnr_is_build = $(filter $(1),$(BUILDS))
pnr_top = $(if $(call pnr_is_build,$(1)),$(TOP),$(1))
pnr_build = $(if $(call pnr_is_build,$(1)),$(1),default)
pnr_files = $(if $(call pnr_is_build,$(1)),-f rtl/build_$(1).f,-f rtl/dsc.f)
pnr_nickname = $(call pnr_top,$(1))_$(call pnr_build,$(1))
pnr_netlist = $(PNR_DIR)/$(1)/synth/$(call pnr_top,$(1)).v
pnr_reports = $(PNR_DIR)/$(1)/layout/reports/asap7/$(call pnr_nickname,$(1))/base
pnr_logs = $(PNR_DIR)/$(1)/layout/logs/asap7/$(call pnr_nickname,$(1))/base
pnr_routed = $(PNR_DIR)/$(1)/layout/results/asap7/$(call pnr_nickname,$(1))/base/6_final.v

pnr: $(foreach b,$(PNR_BUILDS) $(PNR_UNITS),pnr-$(b))

pnr-units: $(foreach u,$(PNR_UNITS),pnr-$(u))

pnr-%: FORCE
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-layout-$*
	$(MAKE) --no-print-directory pnr-check-$*
	$(MAKE) --no-print-directory pnr-equiv-$*

pnr-synth-%: FORCE
	rm -rf $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/stages
	$(call synth_command,$(call pnr_top,$*),$(call pnr_files,$*),$(PNR_DIR)/$*/synth,$(MACRO_MODELS),$(abspath $(PNR_DIR)/$*/stages),report)

pnr-layout-%: FORCE
	$(call layout_command,$(PNR_DIR)/$*/layout,$(call pnr_netlist,$*),syn/dsc_top.sdc,syn/config.mk,$(call pnr_nickname,$*),DSC_BUILD=$(call pnr_build,$*) DSC_TOP=$(call pnr_top,$*))

pnr-check-%: FORCE
	syn/check_layout.py $(call pnr_reports,$*) $(call pnr_logs,$*)/5_2_route.log --period $(PNR_PERIOD)

pnr-equiv-%: FORCE
	$(call equiv_command,$(PNR_DIR)/$*/equiv,$(call pnr_top,$*),$(call pnr_routed,$*),$(PNR_DIR)/$*/stages,$(MACRO_MODELS),$(call pnr_files,$*))

# GATE-LEVEL SIMULATION
# The synthesized netlist of each laid-out build runs one top-level test from
# unknown, with a checker that every control output is known after reset.
GLS_TEST_small := fronthaul_path_small
GLS_TEST_small4 := protect_random_small4
GLS_TEST_default := fronthaul_path
GLS_FILES := -f dv/models/models.f -f dv/tb/tb.f dv/gls/dsc_top_known_checker.sv

gls: $(foreach b,$(PNR_BUILDS),gls-$(b))

gls-%: SIM_TIMEOUT = $(GLS_TIMEOUT)
gls-%: FORCE
	@[ -s $(call pnr_netlist,$*) ] || $(MAKE) --no-print-directory pnr-synth-$*
	@mkdir -p $(BUILD_DIR)/gls/$*; grep '^-G' rtl/build_$*.f > $(BUILD_DIR)/gls/$*/parameters.f
	@$(call judge,$(GLS_TEST_$*),$(firstword $($(GLS_TEST_$*)_SEEDS)),$(BUILD_DIR)/gls/$*,$(call gls_command,$(or $($(GLS_TEST_$*)_GLS_TOP),$($(GLS_TEST_$*)_TOP)),-f $(BUILD_DIR)/gls/$*/parameters.f $(call pnr_netlist,$*) $(GLS_FILES) $(TOP_TEST_FILES),$(firstword $($(GLS_TEST_$*)_SEEDS)),DSC_NETLIST,$($(GLS_TEST_$*)_PLUSARGS)))
	@grep -q '^PASS' $(BUILD_DIR)/gls/$*/result

# SIMULATION
test: $(call run_results,sim,$(ORDERED_TESTS))
	@$(call summarize,$^)

test-%: $$(call run_results,sim,$$*)
	@$(if $(filter $*,$(ALL_TESTS) $(LONG_TESTS)),,echo "unknown test $*"; exit 1;) $(call summarize,$^)

# The simulator keeps one compiled model per configuration in its cache, and its
# first run also compiles the model's fast form, which it writes back at the
# end. Runs of one model that start together each write it back, and a run
# whose fast form is rewritten under it leaves the model marked slow for all
# later runs (about three times slower; seen in CI). So in make test the
# first run of each model, that of the first test and seed in ORDERED_TESTS,
# runs before the other runs of that model, which then share its fast form.
# A run from a random two-state start is a model of its own.
sim_model = $(if $($(1)_RANDOM_INIT),,$(call binary_of,$(1)))
sim_first = $(firstword $(foreach t,$(ORDERED_TESTS),$(if $(filter $(call sim_model,$(1)),$(call sim_model,$(t))),$(t))))
sim_leader = $(if $(call sim_model,$(1)),$(if $(call sim_first,$(1)),$(BUILD_DIR)/sim/$(call sim_first,$(1))/seed$(firstword $(call seeds_of,$(call sim_first,$(1))))/result))

# Each run writes the hit counts of the cover points it holds to covers.txt
# beside its log, and make coverage adds them up. The old result goes first
# with the old counts, so that a run killed before its end leaves no result
# for make coverage to count.
$(BUILD_DIR)/sim/%/result: $$(if $$(filter test,$$(MAKECMDGOALS)),$$(filter-out $$@,$$(call sim_leader,$$(call stem_test,$$*)))) FORCE
	@rm -f $@ $(@D)/covers.txt; \
	$(call judge,$(call stem_test,$*),$(call stem_seed,$*),$(@D),$(call sim_command,$($(call stem_test,$*)_TOP),$(call file_args,$($(call stem_test,$*)_FILES)),$(call stem_seed,$*),$($(call stem_test,$*)_PARAMS),$($(call stem_test,$*)_DEFINES),$($(call stem_test,$*)_RANDOM_INIT),$($(call stem_test,$*)_PLUSARGS) cover_log=$(@D)/covers.txt))

# VERILATOR SIMULATION
vtest: $(call run_results,vsim,$(ORDERED_TESTS))
	@$(call summarize,$^)

vtest-%: $$(call run_results,vsim,$$*)
	@$(if $(filter $*,$(ALL_TESTS) $(LONG_TESTS)),,echo "unknown test $*"; exit 1;) $(call summarize,$^)

# $(call verilator_build,binary,options)
# A failed build leaves its exit code in build.status, and every run of the
# binary then fails on it. Verilator takes every module that no other one
# instantiates as a top when a binary has several.
#
# Verilator writes the model, and make compiles it. That make joins the job
# server of make -j (GNU make 4.4 passes it to every recipe), so the compiler
# jobs of all models share the job slots and one model compiles on every slot
# that is free. The line does not name $(MAKE), so that make -n runs nothing. A binary takes VSIM_BUILD_FLAGS
# (Verilator options) and VSIM_MAKE_FLAGS (options of that make) unless it
# sets NAME_BUILD_FLAGS or NAME_MAKE_FLAGS. Most unit testbenches run for
# seconds, so they are compiled without optimization in one piece, which takes
# a third of the time; those that run long take VSIM_OPT_BUILD_FLAGS and
# VSIM_OPT_MAKE_FLAGS, or VSIM_OPT_ALL_MAKE_FLAGS where the testbench's own
# initial blocks take most of the run. ccache, where installed, keeps the
# Verilator runtime that every build compiles again.
define verilator_build
mkdir -p $(@D); rc=0; begin=$$(date +%s); \
timeout $(VSIM_BUILD_TIMEOUT) $(VERILATOR) $(2) --prefix Vsim \
  $(or $($(1)_BUILD_FLAGS),$(VSIM_BUILD_FLAGS)) \
  $(if $(word 2,$($(1)_TOP)),-Wno-MULTITOP,--top-module $($(1)_TOP)) \
  -Mdir $(@D)/obj -o sim $(foreach p,$($(1)_PARAMS),-G$(p)) $(foreach d,$($(1)_DEFINES),+define+$(d)) \
  $(call file_args,$($(1)_FILES)) > $(@D)/build.log 2>&1 || rc=$$?; \
left=$$(( $(VSIM_BUILD_TIMEOUT) - ($$(date +%s) - begin) )); \
if [ $$rc -eq 0 ] && [ $$left -le 0 ]; then rc=124; fi; \
if [ $$rc -eq 0 ]; then \
  CCACHE_DIR=$(abspath $(BUILD_DIR))/ccache \
  timeout $$left $(VSIM_MAKE) --no-print-directory -C $(@D)/obj -f Vsim.mk \
    $(or $($(1)_MAKE_FLAGS),$(VSIM_MAKE_FLAGS)) $(if $(CCACHE),OBJCACHE=$(CCACHE)) \
    >> $(@D)/build.log 2>&1 || rc=$$?; \
fi; \
echo $$rc > $@; echo $$(( $$(date +%s) - begin )) > $(@D)/seconds; \
if [ $$rc -ne 0 ]; then echo "Verilator build of $(1) failed, see $(@D)/build.log"; fi
endef

# $(call verilator_run,test,seed,build status,extra run options,leading plusargs)
verilator_run = $(call judge,$(1),$(2),$(@D),sh -c '[ "$$(cat $(3))" = 0 ] || { echo "build failed: $(dir $(3))build.log"; exit 1; }; exec $(dir $(3))obj/sim +verilator+seed+$(2) $(VSIM_RUN_FLAGS) $(foreach a,$(5) $($(1)_PLUSARGS),+$(a)) $(4)',$(VSIM_TRAILER))

$(BUILD_DIR)/vsim-build/%/build.status: FORCE
	@$(call verilator_build,$*,$(VSIM_FLAGS))

$(BUILD_DIR)/vsim/%/result: $$(BUILD_DIR)/vsim-build/$$(call binary_of,$$(call stem_test,$$*))/build.status FORCE
	@$(call verilator_run,$(call stem_test,$*),$(call stem_seed,$*),$<)

# COVERAGE
# Line and branch coverage is measured under Verilator on the unit tests and
# the top-level tests of every build but the default one, whose Verilator
# model and runs were the largest share of the target. The
# cover points are counted from the runs of make test in the simulator, every
# build included, so make test must have run in the same BUILD_DIR first. A
# test may run fewer seeds (NAME_COVERAGE_SEEDS) or shorter
# (NAME_COVERAGE_PLUSARGS, read ahead of its own run-time options) here.
COVERAGE_BUILDS := $(filter-out default,$(BUILDS))
COVERAGE_TESTS := $(filter $(foreach b,$(COVERAGE_BUILDS),$(TOP_TESTS_$(b))) $(UNIT_TESTS),$(ORDERED_TESTS))

# With make test in the same call, the cover points are read once its runs
# have ended.
coverage: $(call coverage_results,$(COVERAGE_TESTS)) | $(if $(filter test,$(MAKECMDGOALS)),$(call run_results,sim,$(ORDERED_TESTS)))
	@status=0; { $(call summarize,$^); } || status=1; \
	$(PYTHON) dv/coverage/check_coverage.py --out $(BUILD_DIR)/coverage \
	  --exclusions dv/coverage/exclusions.txt --no-data "$(NO_COVERAGE_TESTS)" \
	  --cover-runs "$(call run_results,sim,$(ORDERED_TESTS))" $^ || status=1; \
	exit $$status

# The coverage models alone, in the order of ORDERED_TESTS, longest first.
# A later make coverage with COVERAGE_MODELS=built takes every model that has
# a build.status as it is. A failed build keeps its status, so its runs fail.
COVERAGE_MODELS ?=
first_of_each = $(if $(1),$(firstword $(1)) $(call first_of_each,$(filter-out $(firstword $(1)),$(1))))
# A test without coverage data (NO_COVERAGE_TESTS) has no model to build.
coverage_binaries = $(call first_of_each,$(foreach t,$(filter-out $(NO_COVERAGE_TESTS),$(COVERAGE_TESTS)),$(call binary_of,$(t))))

coverage-models: $(foreach b,$(coverage_binaries),$(BUILD_DIR)/vcov-build/$(b)/build.status)
	@failed=0; for status in $^; do [ "$$(cat $$status)" = 0 ] || failed=$$((failed + 1)); done; \
	echo "coverage models: $(words $^), $$failed failed to build"; [ $$failed -eq 0 ]

# The runs need only the linked binary, so once a model is built its
# generated C++, objects and precompiled headers are removed (the 53 models
# took 4.0 GB with them and take 0.23 GB without). A later build of an
# unchanged model then compiles it again, which VCOV_KEEP_OBJECTS=1 avoids.
VCOV_KEEP_OBJECTS ?=

$(BUILD_DIR)/vcov-build/%/build.status: $(if $(filter built,$(COVERAGE_MODELS)),,FORCE)
	@$(call verilator_build,$*,$(VSIM_FLAGS) $(VCOV_FLAGS))$(if $(VCOV_KEEP_OBJECTS),,; \
	if [ "$$(cat $@)" = 0 ]; then find $(@D)/obj -mindepth 1 -maxdepth 1 ! -name sim -exec rm -rf {} +; fi)

$(BUILD_DIR)/vcov/%/result: $$(BUILD_DIR)/vcov-build/$$(call binary_of,$$(call stem_test,$$*))/build.status FORCE
	@rm -f $(@D)/coverage.dat; \
	$(call verilator_run,$(call stem_test,$*),$(call stem_seed,$*),$<,+verilator+coverage+file+$(@D)/coverage.dat,$($(call stem_test,$*)_COVERAGE_PLUSARGS))

# FORMAL PROOFS
# Each proof is a .sby file of dv/formal, or FILE.TASK for one task of it. A
# proof passes only when SymbiYosys ends with PASS within FORMAL_TIMEOUT
# seconds. FAIL, ERROR, UNKNOWN, a time-out or a missing tool fails it. A
# proof in bmc mode passes as bounded to its depth, and a task in cover mode
# passes only if every cover of its harness is reached within its depth. Each
# proof runs one solver process, so -j2 keeps to two. The deep proofs and the
# covers that show what each bound reaches run outside CI (make formal-deep).
SBY ?= sby
FORMAL_TIMEOUT ?= 900
FORMAL_DEEP_TIMEOUT ?= 10800
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla
FORMAL_PROOFS := packer.bmc ledger.credit emitter.bmc ledger.conservation fifo.depth3 fifo.depth4 reg_slice ingest_port.prove ingest_port.reach emitter_port.prove emitter_port.reach
FORMAL_DEEP := ledger.reach packer.reach packer.deep ledger.deep packer.wavelengths emitter.reach

# $(call sby_option,file,task,option) reads "task: option value" or "option value"
sby_option = $$( { sed -n "s/^$(2): *$(3)  *//p" $(1); sed -n "s/^$(3)  *//p" $(1); } 2>/dev/null | head -n 1)

formal: $(foreach p,$(FORMAL_PROOFS),$(BUILD_DIR)/formal/$(p)/result)
	@$(call summarize,$^)

formal-deep: FORMAL_TIMEOUT := $(FORMAL_DEEP_TIMEOUT)
formal-deep: $(foreach p,$(FORMAL_DEEP),$(BUILD_DIR)/formal/$(p)/result)
	@$(call summarize,$^)

formal-%: $(BUILD_DIR)/formal/%/result
	@$(call summarize,$^)

formal-tools:
	@for tool in $(FORMAL_TOOLS) timeout; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

$(BUILD_DIR)/formal/%/result: formal-tools FORCE
	@file=dv/formal/$(word 1,$(subst ., ,$*)).sby; task=$(word 2,$(subst ., ,$*)); \
	mkdir -p $(@D); rm -f $@; rc=0; begin=$$(date +%s); \
	if [ -f $$file ]; then \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(@D)/run $$file $$task > $(@D)/sby.log 2>&1 || rc=$$?; \
	fi; \
	seconds=$$(( $$(date +%s) - begin )); \
	verdict=$$(sed -n 's/.* DONE (\([A-Z]*\), rc=.*/\1/p' $(@D)/sby.log 2>/dev/null | tail -n 1); \
	mode=$(call sby_option,$$file,$$task,mode); depth=$(call sby_option,$$file,$$task,depth); \
	if [ ! -f $$file ]; then status="FAIL (no $$file)"; \
	elif [ $$rc -eq 124 ]; then status="FAIL (time-out after $(FORMAL_TIMEOUT) s)"; \
	elif [ -z "$$verdict" ]; then status="FAIL (no verdict, exit $$rc)"; \
	elif [ "$$verdict" != PASS ] || [ $$rc -ne 0 ]; then status="FAIL ($$verdict)"; \
	elif [ "$$mode" = prove ]; then status="PASS (proved)"; \
	elif [ "$$mode" = bmc ] && [ -n "$$depth" ]; then status="PASS (bounded to depth $$depth)"; \
	elif [ "$$mode" = cover ] && [ -n "$$depth" ]; then status="PASS (covers reached within depth $$depth)"; \
	else status="FAIL (mode $$mode without a depth)"; fi; \
	echo "$$status $* $$seconds s $(@D)/sby.log" | tee $@

# TOOLS
tools-check:
	@for tool in $(TOOLS_REQUIRED) $(TOOLS_RELEASE) $(VERILATOR) $(SLANG) timeout; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

versions:
	@$(tool_versions); $(layout_versions); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD_DIR)

FORCE:
