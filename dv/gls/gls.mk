# Simulation of the synthesized netlist

GLS_BUILD := 1
GLS_SYN_DIR := $(SYN_DIR)/$(TOP)_build$(GLS_BUILD)
GLS_NETLIST := $(GLS_SYN_DIR)/$(TOP).v
GLS_TESTS ?= smoke random
GLS_TIMEOUT ?= 3600
PYTHON ?= python3

# Standard cell models of the platform, read where they lie, with empty bodies for the cells
# that have no logic
GLS_CELL_DIR := $(SYN_PLATFORM_DIR)/verilog/stdcell
GLS_CELLS := $(addprefix $(GLS_CELL_DIR)/asap7sc7p5t_, AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
  OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v) $(GLS_CELL_DIR)/empty.v

# Reset bench sources around the netlist, the RTL and a netlist copy without one reset
GLS_BENCH := dv/gls/tb_reset_x.sv
GLS_BROKEN_PORT := s_axil_bvalid
GLS_BROKEN_DIR := $(WORK)/gls_reset_x_broken
GLS_BROKEN := $(GLS_BROKEN_DIR)/$(TOP).v
gls_bench_sources = $(GLS_CELLS) -F $(MODEL_LIST) $(RTL_DIR)/gfr_pkg.sv $(1) $(GLS_BENCH)
GLS_RTL_SOURCES := $(call sim_define,GFR_RTL) -F $(RTL_LIST) -F $(MODEL_LIST) $(GLS_BENCH)

# Top-level testbench around the netlist, in the second simulator's build with random start
# values. Verilator's own build of a netlist this size takes far longer.
GLS_TB := $(TB_BUILD_DIR)/tb_gls_small/Vgfr_top
GLS_RUN_FLAGS := +verilator+rand+reset+2

GLS_CHECKS := $(addprefix gls_,$(GLS_TESTS)) gls_reset_x gls_reset_x_rtl gls_reset_x_broken
.PHONY: gls $(GLS_CHECKS)

gls:
	@rm -f $(addprefix $(RESULTS)/,$(GLS_CHECKS))
	@mkdir -p $(RESULTS)
	@if [ -s $(GLS_NETLIST) ] && [ -n "$$(find $(call tool_list_files,$(RTL_LIST)) -newer $(GLS_NETLIST) -print -quit)" ]; then \
	  echo "gls: note: some RTL is newer than $(GLS_NETLIST), make synth BUILD=$(GLS_BUILD) refreshes it"; fi
	@$(MAKE) --no-print-directory -k $(GLS_CHECKS) || true
	@$(SUMMARIZE) gls $(RESULTS) $(KNOWN_FAILURES) $(GLS_CHECKS)

# Synthesize the small build only when its netlist is missing. A missed clock does not matter
# here, so the run counts as long as it wrote the netlist.
$(GLS_NETLIST):
	@echo "gls: no netlist of build $(GLS_BUILD), synthesizing it"
	@$(call synth_run,$(TOP),$(GLS_BUILD),$(GLS_SYN_DIR),$(SYN_SDC),$(RTL_LIST),$(SYN_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),$(SYN_THREADS)) || true
	@if [ -s $@ ]; then echo "gls: netlist written to $@"; else echo "gls: synthesis wrote no netlist"; exit 1; fi

# Build the C++ testbench of dv/tb around the netlist, which keeps the ports of gfr_top
$(GLS_TB): $(GLS_NETLIST) $(TB_SOURCES) $(TB_HEADERS) $(MODEL_LIST) $(call tool_list_files,$(MODEL_LIST))
	@echo "Building the testbench around the netlist of build $(GLS_BUILD)"
	@mkdir -p $(@D)
	@if [ -z "$(SIM_VERILATE)" ]; then echo "SIM_VERILATE is not defined"; exit 1; fi
	@$(SIM_VERILATE) $(TB_VFLAGS) --build -j $(TB_SIM2_JOBS) --timing --timescale 1ns/1ps --Mdir $(@D) \
		-CFLAGS "-O2 $(TB_CFLAGS) -DTB_BUILD_SEL=$(GLS_BUILD)" \
		$(GLS_CELLS) -F $(MODEL_LIST) $(GLS_NETLIST) $(abspath $(TB_SOURCES)) -o Vgfr_top > $(@D)/build.log 2>&1 \
		|| { tail -n 40 $(@D)/build.log; exit 1; }
	@test -x $@ || { echo "FAIL gls: the build wrote no $@"; tail -n 40 $(@D)/build.log; exit 1; }

# Top-level tests on the netlist, with the seeds and arguments of their RTL runs
# $(call gls_test_rule,TEST)
define gls_test_rule
gls_$(1): $(GLS_TB)
	@$$(RUN_CHECK) $$@ $$(RESULTS) $$(WORK)/$$@/test.log --pass-line --timeout $$(GLS_TIMEOUT) \
	  --run "$$(GLS_TB) +test=$(1) +name=$$@ +seed=$(call tb_seed,$(1)) $$(GLS_RUN_FLAGS) \
	    +verilator+seed+$(call tb_seed,$(1)) $$(TB_ARGS_$(1))"
endef

$(foreach t,$(GLS_TESTS),$(eval $(call gls_test_rule,$(t))))

# Control outputs through reset from unknown state, on the netlist and on the RTL
gls_reset_x: $(GLS_NETLIST)
	@$(RUN_CHECK) $@ $(RESULTS) $(WORK)/$@/test.log --pass-line \
	  --build "$(call sim_netlist_build,tb_reset_x,$(call gls_bench_sources,$(GLS_NETLIST)))" \
	  --run "$(call sim_netlist_run,tb_reset_x,$(call gls_bench_sources,$(GLS_NETLIST)),$(SEED),+name=$@)"

gls_reset_x_rtl:
	@$(RUN_CHECK) $@ $(RESULTS) $(WORK)/$@/test.log --pass-line \
	  --build "$(call sim_build,tb_reset_x,$(GLS_RTL_SOURCES))" \
	  --run "$(call sim_run,tb_reset_x,$(GLS_RTL_SOURCES),$(SEED),+name=$@)"

# The same bench must fail on a copy of the netlist whose register behind one control output
# has lost its reset, and must name that output in the first cycle after reset
gls_reset_x_broken: $(GLS_NETLIST)
	@mkdir -p $(GLS_BROKEN_DIR)
	@$(RUN_CHECK) $@ $(RESULTS) $(WORK)/$@/test.log \
	  --build "$(PYTHON) dv/gls/drop_reset.py $(GLS_NETLIST) $(GLS_BROKEN_PORT) $(GLS_BROKEN) && \
	    $(call sim_netlist_build,tb_reset_x,$(call gls_bench_sources,$(GLS_BROKEN)))" \
	  --run "if $(call sim_netlist_run,tb_reset_x,$(call gls_bench_sources,$(GLS_BROKEN)),$(SEED),+name=$@) \
	      > $(GLS_BROKEN_DIR)/sim.log 2>&1; then cat $(GLS_BROKEN_DIR)/sim.log; \
	      echo 'the bench passed a netlist without the reset of $(GLS_BROKEN_PORT)'; exit 1; fi; \
	    cat $(GLS_BROKEN_DIR)/sim.log; \
	    grep -Eq 'first cycle after reset: $(GLS_BROKEN_PORT) is [xz]' $(GLS_BROKEN_DIR)/sim.log"
