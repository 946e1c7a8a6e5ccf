# Guardafui-ROB build and test

SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD_DIR ?= build
RTL_DIR ?= rtl
RESULTS := $(BUILD_DIR)/results
WORK := $(BUILD_DIR)/work
SEED ?= 1

VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CC ?= gcc

include tools/tools.mk

# Sources
TOP := gfr_top
RTL_LIST := $(RTL_DIR)/gfr.f
MODEL_LIST := $(RTL_DIR)/sim_models.f
VLT_WAIVERS := $(RTL_DIR)/lint_waivers.vlt
SLANG_WAIVERS := $(RTL_DIR)/lint_waivers_slang.f
LIB_SOURCES := $(RTL_DIR)/gfr_pkg.sv $(addprefix $(RTL_DIR)/lib/, \
  gfr_fifo.sv gfr_rr_arb.sv gfr_rst_sync.sv gfr_ram_sp.sv gfr_ram_1r1w.sv)
KNOWN_FAILURES := dv/known_failures.txt

# Builds by name and BUILD parameter
BUILDS := large small formal
build_number = $(if $(filter large,$(1)),0,$(if $(filter small,$(1)),1,2))

RUN_CHECK := dv/scripts/run_check.sh
SUMMARIZE := dv/scripts/summarize.sh

# Verilator for tests: random start state, assertions on. Most unit testbenches run for seconds,
# so their C++ is compiled without optimization and without grouping files, which took a third off
# their build time. The builds in VLT_OPTIMIZED run for a minute or more unoptimized and take -O1.
# The compiler cache, where installed, saves compiling Verilator's own runtime again for every
# build.
VLT_BUILD_JOBS ?= 2
VLT_FLAGS ?= --binary -j $(VLT_BUILD_JOBS) --output-groups 0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  --assert --timescale 1ns/1ps -Wno-fatal --x-assign unique --x-initial unique
VLT_OPTIMIZED := unit_check unit_pools unit_regs unit_release unit_release_close unit_splitter \
  unit_splitter_small
OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export OBJCACHE
VLT_RUN_FLAGS ?= +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Line, branch and cover point counts in every Verilator test build. Each test leaves its own
# coverage.dat beside its log, and make coverage merges them. Mutant runs set COVERAGE=0.
COVERAGE ?= 1
COVERAGE_BUILD_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVERAGE_SOURCES := $(if $(filter 1,$(COVERAGE)),dv/cover/gfr_cover.sv)
# $(call coverage_run_flags,TEST)
coverage_run_flags = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(WORK)/$(1)/coverage.dat)

# Test helpers for fragments. Each runs one test as a recipe line, records PASS or FAIL in
# $(RESULTS) and needs the testbench to print "PASS <test name>" itself.
# Tests that differ only in their plusargs can share one build by naming it as BUILD_NAME. The
# build is locked, so the second test waits and then finds nothing left to compile.
# $(call vlt_test,NAME,TOP,SOURCES[,PLUSARGS[,VERILATOR_OPTIONS[,BUILD_NAME]]])
vlt_obj = $(WORK)/$(or $(6),$(1))/obj
vlt_opt = $(if $(filter $(or $(6),$(1)),$(VLT_OPTIMIZED)),-O1,-O0)
vlt_test = $(RUN_CHECK) $(1) $(RESULTS) $(WORK)/$(1)/test.log --pass-line \
  --build "mkdir -p $(vlt_obj) && flock $(vlt_obj).lock $(VERILATOR) $(VLT_FLAGS) -MAKEFLAGS OPT_FAST=$(vlt_opt) $(COVERAGE_BUILD_FLAGS) $(5) --top-module $(2) -Mdir $(vlt_obj) $(3)" \
  --run "rm -f $(WORK)/$(1)/coverage.dat; $(vlt_obj)/V$(2) +test=$(1) $(VLT_RUN_FLAGS) $(call coverage_run_flags,$(1)) $(4)"
# $(call sim_test,NAME,TOP,SOURCES[,PLUSARGS])
sim_test = $(RUN_CHECK) $(1) $(RESULTS) $(WORK)/$(1)/test.log --pass-line \
  --build "$(call sim_build,$(2),$(3))" \
  --run "$(call sim_run,$(2),$(3),$(SEED),+test=$(1) $(4))"

.PHONY: help ci lint elab test coverage coverage-large-only model mutants clean check-files versions
.PHONY: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) elab-$(b))

help:
	@echo "Targets: lint elab test coverage coverage-large-only formal mutants model ci clean versions synth synth-unit gls pnr equiv pnr-units pnr-summary"
	@echo "Variables: BUILD_DIR=$(BUILD_DIR) RTL_DIR=$(RTL_DIR) SEED=$(SEED)"

# Continuous integration, the test command of the README. Every step runs, and the run fails
# if any step failed. The coverage step judges the data that the test step left.
CI_STEPS := lint elab test coverage formal mutants

ci:
	@status=0; \
	for step in $(CI_STEPS); do \
	  echo "==== make $$step"; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || status=1; \
	  echo "==== make $$step took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

# Every file list and every file it names must exist
check-files:
	@$(RUN_CHECK) $@ $(RESULTS) $(WORK)/$@/check.log \
	  --run "dv/scripts/check_files.sh $(RTL_DIR) $(RTL_LIST) $(MODEL_LIST) -- \
	    $(VLT_WAIVERS) $(SLANG_WAIVERS) $(KNOWN_FAILURES)"

# Lint with Verilator and slang on each build
LINT_CHECKS := check-files $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint:
	@rm -f $(addprefix $(RESULTS)/,$(LINT_CHECKS))
	@$(MAKE) --no-print-directory -k $(LINT_CHECKS) || true
	@$(SUMMARIZE) lint $(RESULTS) $(KNOWN_FAILURES) $(LINT_CHECKS)

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
ELAB_CHECKS := check-files $(foreach b,$(BUILDS),elab-$(b))

elab:
	@rm -f $(addprefix $(RESULTS)/,$(ELAB_CHECKS))
	@$(MAKE) --no-print-directory -k $(ELAB_CHECKS) || true
	@$(SUMMARIZE) elab $(RESULTS) $(KNOWN_FAILURES) $(ELAB_CHECKS)

# Lint and elaboration checks of one build
# $(call build_checks,BUILD_NAME)
define build_checks
lint-verilator-$(1):
	@$$(RUN_CHECK) $$@ $$(RESULTS) $$(WORK)/$$@/lint.log \
	  --run "$$(VERILATOR) --lint-only -Wall --top-module $$(TOP) -GBUILD=$(call build_number,$(1)) \
	    $$(VLT_WAIVERS) -F $$(RTL_LIST) -F $$(MODEL_LIST)"

lint-slang-$(1):
	@$$(RUN_CHECK) $$@ $$(RESULTS) $$(WORK)/$$@/lint.log \
	  --run "$$(SLANG) -q -Wextra -Werror --error-limit 0 --top $$(TOP) -G BUILD=$(call build_number,$(1)) \
	    -F $$(SLANG_WAIVERS) -F $$(RTL_LIST) -F $$(MODEL_LIST)"

elab-$(1):
	@$$(RUN_CHECK) $$@ $$(RESULTS) $$(WORK)/$$@/elab.log \
	  --run "$$(call synth_lint,$$(TOP),$(call build_number,$(1)),$$(RTL_LIST),$$(MODEL_LIST))"
endef

$(foreach b,$(BUILDS),$(eval $(call build_checks,$(b))))

# Test fragments. Each dv/unit/<unit>/unit.mk and dv/tb/tb.mk appends the names of its tests
# to TESTS. A test is a phony make target of the same name whose recipe runs it through
# $(call vlt_test,...), $(call sim_test,...) or $(RUN_CHECK) directly. Fragments name sources
# through $(RTL_DIR), $(LIB_SOURCES), $(RTL_LIST) and $(MODEL_LIST), never rtl/ itself, so that
# mutant runs can point them at a copy, and build only below $(WORK)/<test name>.
TESTS :=
TEST_BUILDS :=
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include $(wildcard dv/tb/tb.mk)
.PHONY: $(TESTS)

# The shared testbench builds that fragments add to TEST_BUILDS are made first, with every core,
# and then the tests start in TEST_ORDER, the longest first. Make starts goals in the order given
# but passes over a goal whose build is still running, so without the first stage the long tests
# would start after every unit test.
TEST_ORDER = $(foreach t,$(TESTS_FIRST),$(filter $(t),$(TESTS))) $(filter-out $(TESTS_FIRST),$(TESTS))

test:
	@if [ -z "$(strip $(TESTS))" ]; then echo "no tests found in dv/unit/*/unit.mk or dv/tb/tb.mk"; exit 1; fi
	@rm -f $(addprefix $(RESULTS)/,$(TESTS)) $(RESULTS)/test-output.log
	@rm -f $(foreach t,$(COVERAGE_TESTS),$(WORK)/$(t)/coverage.dat)
	@mkdir -p $(RESULTS)
	@{ $(if $(strip $(TEST_BUILDS)),$(MAKE) --no-print-directory -k $(TEST_BUILDS) || true;) \
	  $(MAKE) --no-print-directory -k $(TEST_ORDER) || true; } 2>&1 | tee $(RESULTS)/test-output.log
	@$(SUMMARIZE) test $(RESULTS) $(KNOWN_FAILURES) --log $(RESULTS)/test-output.log $(TESTS)

# Coverage of the last make test: merge every Verilator test's counts and judge them against
# the line and branch target and the cover points. The large build's top-level tests count
# cover points only, and COVERAGE_LARGE_ONLY lists the lines and branches that they alone reach.
COVERAGE_TESTS = $(filter-out %_sim tb_sim2_%,$(TESTS))
COVERAGE_LARGE_TESTS = $(filter tb_%_large,$(COVERAGE_TESTS))
COVERAGE_LARGE_ONLY := dv/coverage/large_only.txt
COVERAGE_TARGET ?= 90
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVER_CHECKS := $(addprefix cover_,$(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' -e 's/[[:space:]].*//' dv/cover/cover_points.txt))

coverage:
	@mkdir -p $(RESULTS) $(COVERAGE_DIR)
	@rm -f $(RESULTS)/coverage $(addprefix $(RESULTS)/,$(COVER_CHECKS))
	@dv/scripts/coverage.py --work $(WORK) --out $(COVERAGE_DIR) --rtl $(RTL_DIR) \
	    --exclusions dv/coverage/exclusions.txt --cover-points dv/cover/cover_points.txt \
	    --results $(RESULTS) --large-only $(COVERAGE_LARGE_ONLY) \
	    --target $(COVERAGE_TARGET) $(COVERAGE_TESTS) 2>&1 | tee $(COVERAGE_DIR)/coverage.log; \
	  if [ $${PIPESTATUS[0]} -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict coverage" | tee $(RESULTS)/coverage
	@$(SUMMARIZE) coverage $(RESULTS) $(KNOWN_FAILURES) coverage $(COVER_CHECKS)

# List of the lines and branches that only the large build reaches, outside CI. Run make test
# first. This target runs the large build's top-level tests again in a build folder of their own
# with lines and branches counted, and compares them with the other tests of the last make test.
LARGE_LINES_DIR := $(BUILD_DIR)/large_lines

coverage-large-only:
	@$(MAKE) --no-print-directory -k BUILD_DIR=$(LARGE_LINES_DIR) TB_LARGE_LINES=1 $(COVERAGE_LARGE_TESTS) || true
	@dv/scripts/coverage.py --work $(WORK) --out $(LARGE_LINES_DIR)/coverage --rtl $(RTL_DIR) \
	    --exclusions dv/coverage/exclusions.txt --cover-points dv/cover/cover_points.txt \
	    --results $(LARGE_LINES_DIR)/results --target $(COVERAGE_TARGET) \
	    --large-only $(COVERAGE_LARGE_ONLY) --write-large-only --large-work $(LARGE_LINES_DIR)/work \
	    --large-tests $(COVERAGE_LARGE_TESTS) -- $(COVERAGE_TESTS)

# Murphi models, outside CI. A model that runs past MODEL_TIMEOUT seconds fails and must be
# cut down.
MODELS := $(wildcard doc/model/*.m)
MODEL_TIMEOUT ?= 300

model:
	@if [ -z "$(MODELS)" ]; then echo "no models found in doc/model"; exit 1; fi
	@status=0; \
	for model in $(MODELS); do \
	  name=$$(basename $$model .m); \
	  out=$(WORK)/model/$$name; \
	  mkdir -p $$out; \
	  echo "model $$name: generating the checker"; \
	  $(RUMUR) --output $$out/$$name.c $$model || { echo "FAIL model $$name"; status=1; continue; }; \
	  echo "model $$name: compiling"; \
	  $(CC) -std=c11 -O2 -mcx16 -o $$out/$$name $$out/$$name.c -lpthread || { echo "FAIL model $$name"; status=1; continue; }; \
	  echo "model $$name: checking"; \
	  if timeout $(MODEL_TIMEOUT) $$out/$$name > $$out/$$name.log 2>&1; then echo "PASS model $$name"; \
	  else tail -n 40 $$out/$$name.log; echo "FAIL model $$name"; status=1; fi; \
	done; \
	while read -r model constant expected; do \
	  case "$$model" in ''|'#'*) continue;; esac; \
	  name=$$(basename $$model .m)_no_$$constant; \
	  out=$(WORK)/model/$$name; \
	  mkdir -p $$out; \
	  echo "model $$name: $$constant set to false, expecting \"$$expected\""; \
	  sed "s/^\( *$$constant:\) true;/\1 false;/" doc/model/$$model > $$out/$$name.m; \
	  grep -q "^ *$$constant: false;" $$out/$$name.m || { echo "FAIL model $$name: no constant $$constant"; status=1; continue; }; \
	  $(RUMUR) --output $$out/$$name.c $$out/$$name.m > /dev/null && \
	  $(CC) -std=c11 -O2 -mcx16 -o $$out/$$name $$out/$$name.c -lpthread || { echo "FAIL model $$name"; status=1; continue; }; \
	  timeout $(MODEL_TIMEOUT) $$out/$$name > $$out/$$name.log 2>&1; \
	  if grep -q "$$expected" $$out/$$name.log; then echo "PASS model $$name (counterexample found)"; \
	  else echo "FAIL model $$name: expected counterexample not found"; status=1; fi; \
	done < doc/model/variants.txt; \
	exit $$status

# Mutants of the units that have joined CI
mutants:
	@COVERAGE=0 BUILD_DIR=$(BUILD_DIR) dv/mutants/run.sh --ci

versions:
	@$(tool_versions)
	@$(VERILATOR) --version
	@$(SLANG) --version

clean:
	rm -rf $(BUILD_DIR)

# Synthesis and static timing
include syn/synth.mk

# Formal proofs
-include dv/formal/formal.mk

# Netlist simulation, outside CI
-include dv/gls/gls.mk

# Layout and equivalence, outside CI
include pnr/pnr.mk
