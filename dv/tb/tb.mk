# Top-level testbench builds and tests
#
# Included by the top Makefile and run from the repository root. The two
# testbench builds are shared by every test of their size. SIM_VERILATE is the
# second simulator's build command, which takes Verilator's options.

include dv/tests/test_list.mk

TB_BUILD_DIR ?= $(BUILD_DIR)
TB_TIMEOUT ?= 900

TB_SOURCES := \
	dv/tb/tb_main.cpp \
	dv/tb/tb_env.cpp \
	dv/tb/tb_models.cpp \
	dv/tb/tb_expiry.cpp \
	dv/tb/tb_ledger.cpp \
	dv/tb/tb_tests.cpp \
	dv/tb/tb_tests_rates.cpp \
	dv/tb/tb_tests_abort.cpp \
	dv/tb/tb_tests_live.cpp \
	dv/tb/tb_tests_reset.cpp \
	dv/tb/tb_tests_sweep.cpp \
	dv/tb/tb_tests_share.cpp \
	dv/tb/tb_tests_stress.cpp \
	dv/tb/tb_tests_window.cpp \
	dv/tb/tb_tests_reserve.cpp \
	dv/tb/tb_tests_flush.cpp \
	dv/tb/tb_tests_skid.cpp \
	dv/tb/tb_guard.cpp \
	dv/tb/tb_tests_guard.cpp \
	dv/tb/tb_tests_ports_latency.cpp \
	dv/tb/tb_tests_ports_control.cpp \
	dv/tb/tb_tests_ports_saturated.cpp \
	dv/tb/tb_tests_ports_flood.cpp \
	dv/tb/tb_tests_flood.cpp \
	dv/tb/tb_tests_ports_orders.cpp \
	dv/tb/tb_tests_ports_trains.cpp \
	dv/tb/tb_tests_neighbours.cpp \
	dv/model/gfr_ref_model.cpp \
	dv/model/gfr_guard_model.cpp

TB_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h) include/gfr_regs.h

# Cycle accounting, silent unless a run passes +perf=N
TB_PERF_SOURCES := dv/perf/gfr_perf_probe.sv

# Property modules of the formal proofs, bound into the second simulator's builds
TB_SVA_SOURCES := \
	dv/formal/gfr_pool_props.sv \
	dv/formal/gfr_block_props.sv \
	dv/formal/gfr_bank_props.sv \
	dv/formal/gfr_release_props.sv \
	dv/formal/gfr_top_props.sv \
	dv/formal/gfr_tag_props.sv \
	dv/formal/gfr_space_props.sv \
	dv/formal/gfr_split_props.sv \
	dv/formal/gfr_egress_props.sv \
	dv/formal/gfr_writer_props.sv \
	dv/formal/gfr_binds.sv
TB_RTL_DEPS = $(RTL_LIST) $(MODEL_LIST) $(call tool_list_files,$(RTL_LIST)) $(call tool_list_files,$(MODEL_LIST))

TB_CFLAGS = -std=c++17 -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath include)

TB_VFLAGS = --cc --exe -O2 --assert \
	--x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module gfr_top

# Verilator translates without building, and the compile runs as a sub-make that shares the
# jobs of make -j, so its files spread over every core. Files are not grouped, because groups
# of six large files were the longest compiles.
TB_VLT_FLAGS = $(TB_VFLAGS) --output-groups 0

# C++ optimization of the model per build. The start-up code (OPT_SLOW) stays unoptimized and
# the harness and reference model take -O2.
TB_OPT_large ?= -O1
TB_OPT_small ?= -O1
TB_OPT_formal ?= -O1
tb_make_opt = OPT_FAST=$(TB_OPT_$(1)) OPT_GLOBAL=-O2 OPT_SLOW=

# Lines and branches are counted on the small build only, which runs the same RTL. The large
# build counts cover points, unless TB_LARGE_LINES=1 (make coverage-large-only).
TB_LARGE_LINES ?= 0
TB_COVERAGE_large = $(if $(filter 1,$(COVERAGE)),$(if $(filter 1,$(TB_LARGE_LINES)),--coverage-line) --coverage-user)
TB_COVERAGE_small = $(COVERAGE_BUILD_FLAGS)
TB_COVERAGE_formal = $(COVERAGE_BUILD_FLAGS)

# The second simulator builds on its own, outside the jobs of make -j
TB_SIM2_JOBS ?= 2
TB_SIM2_OPT ?= -O2

TB_BUILD_large := 0
TB_BUILD_small := 1
TB_BUILD_formal := 2

# Verilator builds, then the second simulator's. Each leaves build.time with the wall, user and
# system seconds of its translation and of its compile.
$(TB_BUILD_DIR)/tb_large/Vgfr_top $(TB_BUILD_DIR)/tb_small/Vgfr_top $(TB_BUILD_DIR)/tb_formal/Vgfr_top: $(TB_BUILD_DIR)/tb_%/Vgfr_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL_DEPS) $(COVERAGE_SOURCES) $(TB_PERF_SOURCES)
	@echo "Building the $* testbench"
	@mkdir -p $(@D)
	@TIMEFORMAT="translate %R %U %S"; { time $(VERILATOR) $(TB_VLT_FLAGS) $(TB_COVERAGE_$*) -GBUILD=$(TB_BUILD_$*) --Mdir $(@D) \
		-CFLAGS "$(TB_CFLAGS) -DTB_BUILD_SEL=$(TB_BUILD_$*)" \
		-F $(RTL_LIST) -F $(MODEL_LIST) $(COVERAGE_SOURCES) $(TB_PERF_SOURCES) $(abspath $(TB_SOURCES)) -o Vgfr_top > $(@D)/build.log 2>&1; } 2> $(@D)/build.time \
		|| { tail -n 40 $(@D)/build.log; exit 1; }
	@echo "Compiling the $* testbench"
	@TIMEFORMAT="compile %R %U %S"; { time $(MAKE) --no-print-directory -C $(@D) -f Vgfr_top.mk $(call tb_make_opt,$*) Vgfr_top >> $(@D)/build.log 2>&1; } 2>> $(@D)/build.time \
		|| { tail -n 40 $(@D)/build.log; exit 1; }
	@echo "Built the $* testbench: $$(tr '\n' ' ' < $(@D)/build.time)"

$(TB_BUILD_DIR)/tb_sim2_large/Vgfr_top $(TB_BUILD_DIR)/tb_sim2_small/Vgfr_top: $(TB_BUILD_DIR)/tb_sim2_%/Vgfr_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_RTL_DEPS) $(TB_SVA_SOURCES)
	@echo "Building the $* testbench for the second simulator"
	@if [ -z "$(SIM_VERILATE)" ]; then echo "SIM_VERILATE is not defined"; exit 1; fi
	@mkdir -p $(@D)
	@TIMEFORMAT="build %R %U %S"; { time $(SIM_VERILATE) $(TB_VFLAGS) --build -j $(TB_SIM2_JOBS) -GBUILD=$(TB_BUILD_$*) --Mdir $(@D) \
		-CFLAGS "$(TB_SIM2_OPT) $(TB_CFLAGS) -DTB_BUILD_SEL=$(TB_BUILD_$*)" \
		-F $(RTL_LIST) -F $(MODEL_LIST) $(TB_SVA_SOURCES) $(abspath $(TB_SOURCES)) -o Vgfr_top > $(@D)/build.log 2>&1; } 2> $(@D)/build.time \
		|| { tail -n 40 $(@D)/build.log; exit 1; }
	@echo "Built the $* testbench for the second simulator: $$(cat $(@D)/build.time)"

# One check per test and build, named tb_<test>_<build>
tb_seed = $(or $(TB_SEED_$(1)),$(TB_SEED_DEFAULT))

# $(call tb_rule,TEST,BUILD,PREFIX,BUILD_FOLDER)
define tb_rule
.PHONY: $(3)$(1)_$(2)
$(3)$(1)_$(2): $(TB_BUILD_DIR)/$(4)/Vgfr_top
	@$(RUN_CHECK) $$@ $(RESULTS) $(WORK)/$$@/test.log --pass-line --timeout $(TB_TIMEOUT) \
		--run "rm -f $(WORK)/$$@/coverage.dat; $(TB_BUILD_DIR)/$(4)/Vgfr_top +test=$(1) +name=$$@ +seed=$(call tb_seed,$(1)) $(TB_ARGS_$(1)) $(TB_ARGS_$(1)_$(2)) $(if $(filter tb_,$(3)),$(call coverage_run_flags,$$@))"
endef

TB_TEST_TARGETS := \
	$(foreach t,$(TB_TESTS_BOTH),tb_$(t)_large tb_$(t)_small) \
	$(foreach t,$(TB_TESTS_LARGE),tb_$(t)_large) \
	$(foreach t,$(TB_TESTS_SMALL),tb_$(t)_small) \
	$(foreach t,$(TB_TESTS_FORMAL),tb_$(t)_formal)
TB_SIM2_TARGETS := $(foreach t,$(TB_SIM2_TESTS),tb_sim2_$(t)_large tb_sim2_$(t)_small) \
	$(foreach t,$(TB_SIM2_TESTS_SMALL),tb_sim2_$(t)_small)

$(foreach b,large small,$(foreach t,$(TB_TESTS_BOTH),$(eval $(call tb_rule,$(t),$(b),tb_,tb_$(b)))))
$(foreach t,$(TB_TESTS_LARGE),$(eval $(call tb_rule,$(t),large,tb_,tb_large)))
$(foreach t,$(TB_TESTS_SMALL),$(eval $(call tb_rule,$(t),small,tb_,tb_small)))
$(foreach t,$(TB_TESTS_FORMAL),$(eval $(call tb_rule,$(t),formal,tb_,tb_formal)))
$(foreach b,large small,$(foreach t,$(TB_SIM2_TESTS),$(eval $(call tb_rule,$(t),$(b),tb_sim2_,tb_sim2_$(b)))))
$(foreach t,$(TB_SIM2_TESTS_SMALL),$(eval $(call tb_rule,$(t),small,tb_sim2_,tb_sim2_small)))

.PHONY: tb_build tb_tests tb_sim2_tests
tb_build: $(TB_BUILD_DIR)/tb_large/Vgfr_top $(TB_BUILD_DIR)/tb_small/Vgfr_top
tb_tests: $(TB_TEST_TARGETS)
tb_sim2_tests: $(TB_SIM2_TARGETS)

TESTS += $(TB_TEST_TARGETS) $(TB_SIM2_TARGETS)
TEST_BUILDS += $(addprefix $(TB_BUILD_DIR)/,$(addsuffix /Vgfr_top,tb_large tb_small tb_formal tb_sim2_large tb_sim2_small))

# Seed sweep, outside CI
include dv/tests/regress.mk
