# ============================================================================
# coverage.mk : line and branch coverage of the RTL
# ============================================================================

COV_DIR       := $(BUILD)/coverage
COV_DATA      := $(COV_DIR)/data
COV_FLAGS     := --coverage-line --coverage-user $(ROOT)/dv/coverage/coverage.vlt \
                 --output-split 100000
COV_THRESHOLD := 90
COV_REPORT    := $(COV_DIR)/report.txt
COV_PLAN      := $(ROOT)/dv/coverage/cover_points.txt

# Builds of make test that carry counters. Their runs serve both targets, and
# every other build keeps the simulator. A build with counters costs many
# times the processor time of the simulator's build, so only those below
# carry them. The route, crossbar, input buffer and crossing (test-cdc)
# builds and the other reorder buffer builds reached no point that these
# miss. The target port test keeps its counters, so that it runs under
# Verilator in CI and counts in coverage.
COV_TOP_CONFIGS    ?= 1x1
COV_ROUTER_CONFIGS ?= single
COV_ROB_CONFIGS    ?= 2x2

# Top-level builds whose run logs give the cover points of the test plan
COV_PLAN_CONFIGS ?= 1x7 2x2 2x1 4x3 4x4 7x1

# The C++ of these builds, the Verilator runtime included, is compiled
# without optimization. Their runs are short, so the compile dominates, and
# the runtime otherwise goes in at -Os in every build. Their C++ files are
# five times Verilator's default size, because each compile first loads the
# precompiled header. With fewer files the crossing reset build took a fifth
# less processor time.
COV_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Without optimization the multicast tree run took over 4 processor minutes,
# so that build keeps -O1
COV_OPT_mctree_cov := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

# The reduction engine's run took over 8 processor minutes without
# optimization, so it keeps -O1 too. The crossing's reduction benches were
# written for the team simulator and run there, without counters.
COV_OPT_reduce := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

COV_UNIT_BUILDS := ram link qos csr_cov mctree_cov cdc_reset targ targ_netrst \
                   red_alu reduce \
                   $(addprefix rob_,$(COV_ROB_CONFIGS)) $(addprefix router_,$(COV_ROUTER_CONFIGS))

# ----------------------------------------------------------------------------
# Hooks of the unit and top-level rules
# ----------------------------------------------------------------------------

# $(1) build name, $(2) run name where the build has several runs. The
# simulator counts no lines or branches, so these builds use Verilator. They
# share the Verilator runtime's objects through ccache, which otherwise
# every build compiles again (about 16 processor seconds each).
cov_unit      = $(and $(COVERAGE),$(filter $(1),$(COV_UNIT_BUILDS)))
unit_verilate = $(if $(call cov_unit,$(1)),OBJCACHE=$(TOP_OBJCACHE) verilator $(COV_FLAGS) \
                  $(or $(COV_OPT_$(1)),$(COV_OPT)),$(SIM_VERILATE))
cov_data      = $(if $(call cov_unit,$(1)),+verilator+coverage+file+$(COV_DATA)/$(or $(2),$(1)).dat)

cov_top      = $(and $(COVERAGE),$(filter $(1),$(COV_TOP_CONFIGS)))
top_verilate = $(if $(call cov_top,$(1)),verilator $(COV_FLAGS) $(COV_OPT),$(SIM_VERILATE))
cov_top_data = $(if $(call cov_top,$(1)),+verilator+coverage+file+$(2))

# The runs write their data into a folder that must exist, and some unit
# builds rely on their parent folder too
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(COV_DATA) $(BUILD)/unit $(TARG_NETRST_BUILD))
endif

# ----------------------------------------------------------------------------
# Runs that leave data
# ----------------------------------------------------------------------------

COV_UNIT_TESTS := test-ram test-link test-qos test-csr-cov test-mctree-cov test-cdc-reset \
                  test-cdc-reset-cut test-targ test-targ-netrst test-rob \
                  test-router test-red-alu test-reduce test-cdc-red

COV_UNIT_DATA := ram link qos csr_cov mctree_cov cdc_reset cdc_reset_cut targ targ_netrst_sync0 \
                 targ_netrst_sync1 red_alu reduce \
                 $(foreach config,$(COV_ROB_CONFIGS),rob_$(config) rob_$(config)_perf) \
                 $(foreach run,$(ROUTER_RUNS),$(if $(filter $(word 1,$(subst :, ,$(run))), \
                   $(COV_ROUTER_CONFIGS)),router_$(subst :,_,$(run))))

top_results = $(foreach config,$(1), \
                $(foreach test,$(TOP_TESTS_$(config)),$(TOP_DIR)/$(config)/$(test).result))

COV_TOP_RESULTS  := $(call top_results,$(COV_TOP_CONFIGS))
COV_PLAN_RESULTS := $(call top_results,$(COV_PLAN_CONFIGS))

COV_FILES := $(patsubst %,$(COV_DATA)/%.dat,$(strip $(COV_UNIT_DATA))) \
             $(COV_TOP_RESULTS:.result=.dat)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------

# The report is written even when a run failed or left no data, and the
# target then fails, as it does below the threshold or with a cover point of
# the test plan not hit in its builds. coverage-report only merges and reports
# the data that is there.
define COV_MERGE
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/merged.dat $(COV_REPORT)
	@files="$(wildcard $(COV_FILES))"; \
	  test -z "$$files" || verilator_coverage --write $(COV_DIR)/merged.dat $$files
	@python3 $(ROOT)/dv/coverage/coverage_report.py $(COV_DIR)/merged.dat --root $(ROOT) \
	  --exclude $(ROOT)/dv/coverage/exclusions.txt --threshold $(COV_THRESHOLD) \
	  --plan $(COV_PLAN) --expect $(COV_FILES) --results $(wildcard $(COV_PLAN_RESULTS)) \
	  --known $(TOP_KNOWN_FAIL) > $(COV_REPORT).tmp; \
	  status=$$?; mv $(COV_REPORT).tmp $(COV_REPORT); cat $(COV_REPORT); \
	  echo "coverage: report in $(COV_REPORT)"; \
	  exit $$status
endef

.PHONY: coverage coverage-report coverage-clean
coverage: $(COV_TOP_RESULTS) $(COV_PLAN_RESULTS) $(COV_UNIT_TESTS)
	$(COV_MERGE)

coverage-report:
	$(COV_MERGE)

coverage-clean:
	rm -rf $(COV_DIR)
