# Tests plug in without edits here. Unit tests live in dv/unit/<unit>/unit.mk
# and top-level tests in dv/tests.mk. Each file appends its test names to
# UNIT_TESTS or TOP_TESTS and sets, for a test NAME:
#
#   NAME_TOP      testbench top module
#   NAME_FILES    .f lists (read with -f, paths from the repository root) and
#                 sources: RTL, testbench, checkers and their bind files
#   NAME_SEEDS    fixed seeds, positive integers, one run each
#   NAME_PARAMS   parameter overrides on the testbench top, as P=V (optional)
#   NAME_DEFINES  macro definitions, as D or D=V (optional)
#   NAME_RANDOM_INIT  a module whose instances start from a random two-state
#                 value drawn from the seed, instead of unknown (optional)
#
# Tests appended to LONG_TESTS run only by name, never in make test.
#
# A run passes when the simulator exits 0 within SIM_TIMEOUT seconds and the
# last line it prints is "TEST PASSED". A time-out is a failure. A test that
# is appended to KNOWN_FAILING, with its reason in a comment, still runs and
# is reported, but does not fail the target.
#
#   make lint test elab           what CI runs
#   make -j2 formal               the SymbiYosys proofs of dv/formal
#   make mutant-proofs            the equivalence proofs of surviving mutants
#   make test-NAME [SEED=n]       one test, on all its seeds or on one
#   make vtest-NAME [SEED=n]      the same testbench under Verilator
#   make BUILD_DIR=build/x ...    another output folder
#   make pnr gls                  the release flow, outside CI
#
# The builds of dsc_top are rtl/build_<name>.f, which hold the source list
# and the parameter overrides of that build.

BUILD_DIR ?= build
SIM_TIMEOUT ?= 600
VSIM_BUILD_TIMEOUT ?= 900
SEED ?=
TOP := dsc_top
BUILDS := default small

include tools/tools.mk
include tools/synth.mk
include tools/layout.mk

UNIT_TESTS :=
TOP_TESTS :=
KNOWN_FAILING :=
LONG_TESTS :=
include $(sort $(wildcard dv/unit/*/unit.mk))
include dv/tests.mk

ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS)
MODEL_LIST := dv/models/models.f
MACRO_MODELS := $(sort $(basename $(notdir $(wildcard dv/models/*.v))))

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_LINT_FLAGS := --lint-only -Wall
SLANG_LINT_FLAGS := -Wextra -Werror
VSIM_FLAGS ?= --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal --build-jobs 2
VSIM_RUN_FLAGS ?= +verilator+rand+reset+2 +verilator+quiet
VSIM_TRAILER := ^- .*: Verilog [$$]finish$$

.PHONY: all lint elab synth pnr gls test vtest mutants mutant-proofs build-check formal formal-tools tools-check versions clean FORCE
.SECONDEXPANSION:

all: lint test elab

# HELPERS
file_args = +incdir+dv/checkers $(foreach f,$(1),$(if $(filter %.f,$(f)),-f $(f),$(f)))
seeds_of = $(or $(SEED),$($(1)_SEEDS),none)
run_results = $(foreach t,$(2),$(foreach s,$(call seeds_of,$(t)),$(BUILD_DIR)/$(1)/$(t)/seed$(s)/result))
stem_test = $(word 1,$(subst /, ,$(1)))
stem_seed = $(patsubst seed%,%,$(word 2,$(subst /, ,$(1))))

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
  rc=0; timeout $(SIM_TIMEOUT) $(4) > $(3)/run.log 2>&1 || rc=$$?; \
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
build-check: FORCE
	$(VERILATOR) --lint-only -Wno-fatal --top-module $(TOP) rtl/lint_waivers.vlt \
	  -f rtl/build_default.f -f $(MODEL_LIST)

# MUTANTS
# Each row of dv/mutants/mutants.tsv is applied to a copy of the tree and run
# against its test; the table's header says more.
MUTANT_JOBS ?= 2

mutants: FORCE
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS) --build $(abspath $(BUILD_DIR))/mutants

# Survivors taken to a proof. Each joins the original and the mutated unit and
# proves them equal by k-induction. A proof that does not close fails.
mutant-proofs: formal-tools
	python3 dv/mutants/prove.py --build $(abspath $(BUILD_DIR))/mutant-proofs

# ELABORATION
elab: $(foreach b,$(BUILDS),elab-$(b))

elab-%: FORCE
	$(call elab_command,$(TOP),-f rtl/build_$*.f -f $(MODEL_LIST),$(MACRO_MODELS))

# SYNTHESIS
synth: synth-default

synth-%: FORCE
	$(call synth_command,$(if $(filter $*,$(BUILDS)),$(TOP),$*),$(if $(filter $*,$(BUILDS)),-f rtl/build_$*.f,-f rtl/dsc.f),$(BUILD_DIR)/synth/$*,$(MACRO_MODELS))

# PLACE AND ROUTE
# The default build is about 320,000 cells, so the small build is laid out
# whole from the same config and constraints; make synth still synthesizes
# and times the default build. The layout's timing decides, so a miss by the
# synthesis estimate is only reported here. Each step can be rerun alone on
# the files of the one before.
PNR_BUILDS := small
PNR_PERIOD := 1876
PNR_DIR := $(BUILD_DIR)/pnr
pnr_netlist = $(PNR_DIR)/$(1)/synth/$(TOP).v
pnr_reports = $(PNR_DIR)/$(1)/layout/reports/asap7/$(TOP)_$(1)/base
pnr_logs = $(PNR_DIR)/$(1)/layout/logs/asap7/$(TOP)_$(1)/base
pnr_routed = $(PNR_DIR)/$(1)/layout/results/asap7/$(TOP)_$(1)/base/6_final.v

pnr: $(foreach b,$(PNR_BUILDS),pnr-$(b))

pnr-%: FORCE
	$(MAKE) --no-print-directory pnr-synth-$*
	$(MAKE) --no-print-directory pnr-layout-$*
	$(MAKE) --no-print-directory pnr-check-$*
	$(MAKE) --no-print-directory pnr-equiv-$*

pnr-synth-%: FORCE
	rm -rf $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/stages
	$(call synth_command,$(TOP),-f rtl/build_$*.f,$(PNR_DIR)/$*/synth,$(MACRO_MODELS),$(abspath $(PNR_DIR)/$*/stages),report)

pnr-layout-%: FORCE
	$(call layout_command,$(PNR_DIR)/$*/layout,$(call pnr_netlist,$*),syn/dsc_top.sdc,syn/config.mk,$(TOP)_$*,DSC_BUILD=$*)

pnr-check-%: FORCE
	syn/check_layout.py $(call pnr_reports,$*) $(call pnr_logs,$*)/5_2_route.log --period $(PNR_PERIOD)

pnr-equiv-%: FORCE
	$(call equiv_command,$(PNR_DIR)/$*/equiv,$(TOP),$(call pnr_routed,$*),$(PNR_DIR)/$*/stages,$(MACRO_MODELS),-f rtl/build_$*.f)

# GATE-LEVEL SIMULATION
# The synthesized netlist of each laid-out build runs one top-level test from
# unknown, with a checker that every control output is known after reset.
GLS_TEST_small := fronthaul_path_small
GLS_TEST_default := fronthaul_path
GLS_FILES := -f dv/models/models.f -f dv/tb/tb.f dv/gls/dsc_top_known_checker.sv

gls: $(foreach b,$(PNR_BUILDS),gls-$(b))

gls-%: SIM_TIMEOUT = $(GLS_TIMEOUT)
gls-%: FORCE
	@[ -s $(call pnr_netlist,$*) ] || $(MAKE) --no-print-directory pnr-synth-$*
	@mkdir -p $(BUILD_DIR)/gls/$*; grep '^-G' rtl/build_$*.f > $(BUILD_DIR)/gls/$*/parameters.f
	@$(call judge,$(GLS_TEST_$*),$(firstword $($(GLS_TEST_$*)_SEEDS)),$(BUILD_DIR)/gls/$*,$(call gls_command,$($(GLS_TEST_$*)_TOP),-f $(BUILD_DIR)/gls/$*/parameters.f $(call pnr_netlist,$*) $(GLS_FILES) $(lastword $($(GLS_TEST_$*)_FILES)),$(firstword $($(GLS_TEST_$*)_SEEDS)),DSC_NETLIST))
	@grep -q '^PASS' $(BUILD_DIR)/gls/$*/result

# SIMULATION
test: $(call run_results,sim,$(ALL_TESTS))
	@$(call summarize,$^)

test-%: $$(call run_results,sim,$$*)
	@$(if $(filter $*,$(ALL_TESTS) $(LONG_TESTS)),,echo "unknown test $*"; exit 1;) $(call summarize,$^)

$(BUILD_DIR)/sim/%/result: FORCE
	@$(call judge,$(call stem_test,$*),$(call stem_seed,$*),$(@D),$(call sim_command,$($(call stem_test,$*)_TOP),$(call file_args,$($(call stem_test,$*)_FILES)),$(call stem_seed,$*),$($(call stem_test,$*)_PARAMS),$($(call stem_test,$*)_DEFINES),$($(call stem_test,$*)_RANDOM_INIT)))

# VERILATOR SIMULATION
vtest: $(call run_results,vsim,$(ALL_TESTS))
	@$(call summarize,$^)

vtest-%: $$(call run_results,vsim,$$*)
	@$(if $(filter $*,$(ALL_TESTS) $(LONG_TESTS)),,echo "unknown test $*"; exit 1;) $(call summarize,$^)

# A failed build leaves its exit code in build.status, and every seed of the
# test then fails on it.
$(BUILD_DIR)/vsim/%/build.status: FORCE
	@mkdir -p $(@D); rc=0; \
	timeout $(VSIM_BUILD_TIMEOUT) $(VERILATOR) $(VSIM_FLAGS) --top-module $($*_TOP) \
	  -Mdir $(@D)/obj -o sim $(foreach p,$($*_PARAMS),-G$(p)) $(foreach d,$($*_DEFINES),+define+$(d)) \
	  $(call file_args,$($*_FILES)) > $(@D)/build.log 2>&1 || rc=$$?; \
	echo $$rc > $@; \
	if [ $$rc -ne 0 ]; then echo "Verilator build of $* failed, see $(@D)/build.log"; fi

$(BUILD_DIR)/vsim/%/result: $$(BUILD_DIR)/vsim/$$(call stem_test,$$*)/build.status FORCE
	@$(call judge,$(call stem_test,$*),$(call stem_seed,$*),$(@D),sh -c '[ "$$(cat $<)" = 0 ] || { echo "build failed: $(<D)/build.log"; exit 1; }; exec $(<D)/obj/sim +verilator+seed+$(call stem_seed,$*) $(VSIM_RUN_FLAGS)',$(VSIM_TRAILER))

# FORMAL PROOFS
# Each proof is a .sby file of dv/formal, or FILE.TASK for one task of it. A
# proof passes only when SymbiYosys ends with PASS within FORMAL_TIMEOUT
# seconds. FAIL, ERROR, UNKNOWN, a time-out or a missing tool fails it. A
# proof in bmc mode passes as bounded to its depth. Each proof runs one
# solver process, so -j2 keeps to two.
SBY ?= sby
FORMAL_TIMEOUT ?= 900
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2
FORMAL_PROOFS := packer.bmc ledger.credit emitter.bmc ledger.conservation fifo.depth3 fifo.depth4 reg_slice

# $(call sby_option,file,task,option) reads "task: option value" or "option value"
sby_option = $$( { sed -n "s/^$(2): *$(3)  *//p" $(1); sed -n "s/^$(3)  *//p" $(1); } 2>/dev/null | head -n 1)

formal: $(foreach p,$(FORMAL_PROOFS),$(BUILD_DIR)/formal/$(p)/result)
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
