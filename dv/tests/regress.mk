# Seed sweep of the random and stress tests, outside CI
#
# make regress runs every test of REGRESS_TESTS on every build of REGRESS_BUILDS once per
# seed of REGRESS_SEEDS, none of which CI uses, REGRESS_JOBS runs at a time. It uses the
# testbench builds of make test. Each run prints its result as it ends and leaves its log
# in $(REGRESS_DIR). A run that fails, crashes or passes REGRESS_TIMEOUT seconds is listed
# at the end with the command that repeats it alone.

REGRESS_TESTS ?= random random_init random_live func_reset_storm abort_storm reset_corners
REGRESS_BUILDS ?= large small
REGRESS_SEEDS ?= 101 102 103 104 105 106 107 108 109 110
REGRESS_JOBS ?= $(shell nproc)
REGRESS_TIMEOUT ?= 3600
REGRESS_DIR := $(BUILD_DIR)/regress

# Run-time arguments beyond the seed; @SEED@ is replaced by the run's seed
REGRESS_ARGS_random_init := +verilator+rand+reset+2 +verilator+seed+@SEED@

regress_args = $(subst @SEED@,$(3),$(REGRESS_ARGS_$(1)))
REGRESS_COUNT := $(words $(foreach t,$(REGRESS_TESTS),$(foreach b,$(REGRESS_BUILDS),$(REGRESS_SEEDS))))
REGRESS_RUNS := $(foreach t,$(REGRESS_TESTS),$(foreach b,$(REGRESS_BUILDS),$(foreach s,$(REGRESS_SEEDS),\
  "$(t) $(b) $(s) $(call regress_args,$(t),$(b),$(s))")))

# One run, given as "test build seed arguments". A pass needs the PASS line of its name.
define REGRESS_ONE
set -- $$0; test=$$1; build=$$2; seed=$$3; shift 3; \
name=$${test}_$${build}_seed$$seed; log=$(REGRESS_DIR)/$$name.log; \
command="$(TB_BUILD_DIR)/tb_$$build/Vgfr_top +test=$$test +name=$$name +seed=$$seed $$*"; \
start=$$(date +%s); \
timeout $(REGRESS_TIMEOUT) $$command +verilator+coverage+file+$(REGRESS_DIR)/$$name.dat > $$log 2>&1; status=$$?; \
took=$$(( $$(date +%s) - start )); \
if [ $$status -eq 0 ] && grep -qx "PASS $$name" $$log; then \
  echo "PASS $$test $$build seed $$seed ($$took s)"; touch $(REGRESS_DIR)/$$name.pass; \
else \
  if [ $$status -eq 124 ]; then why="timed out after $(REGRESS_TIMEOUT) s"; \
  else why=$$(grep -m 1 -E "ERROR|Assertion|%Error|FAIL" $$log || echo "exit status $$status"); fi; \
  echo "FAIL $$test $$build seed $$seed ($$took s): $$why"; \
  echo "$$test $$build seed $$seed: $$why; rerun with $$command" > $(REGRESS_DIR)/$$name.fail; \
fi
endef

.PHONY: regress
regress: $(addsuffix /Vgfr_top,$(addprefix $(TB_BUILD_DIR)/tb_,$(REGRESS_BUILDS)))
	@mkdir -p $(REGRESS_DIR)
	@rm -f $(REGRESS_DIR)/*.pass $(REGRESS_DIR)/*.fail
	@echo "regress: $(words $(REGRESS_TESTS)) tests on $(REGRESS_BUILDS) over seeds $(REGRESS_SEEDS), $(REGRESS_JOBS) at a time"
	@printf '%s\n' $(REGRESS_RUNS) | xargs -d '\n' -n 1 -P $(REGRESS_JOBS) sh -c '$(REGRESS_ONE)'
	@passed=$$(ls $(REGRESS_DIR) | grep -c '\.pass$$'); failed=$$(ls $(REGRESS_DIR) | grep -c '\.fail$$'); \
	if [ $$failed -gt 0 ]; then echo "Failed runs:"; cat $(REGRESS_DIR)/*.fail; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -eq $(REGRESS_COUNT) ]
