# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

ROOT     := $(abspath .)
JOBS     ?= $(shell nproc)

# With make coverage, the tests it shares with make test are built with line
# and branch counters, in a build tree of their own
COVERAGE ?= $(if $(filter coverage%,$(MAKECMDGOALS)),1)
BUILD    ?= $(ROOT)/build$(if $(COVERAGE),/cov)

include tools/tools.mk
include rtl/configs.mk

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------

# Source files of a .f list, options dropped
flist = $(shell grep -v '^[+-]' $(1))

NOC_FILES    := $(call flist,rtl/wn_noc.f)
MODEL_FILES  := $(call flist,rtl/sim_models.f)
INCLUDES     := -Irtl/include

# ----------------------------------------------------------------------------
# Common simulation options
# ----------------------------------------------------------------------------

VFLAGS := --assert --timing -Wno-fatal -Wno-lint -Wno-style \
          -Irtl/include rtl/lint/verilator.vlt \
          --x-assign unique --x-initial unique

TEST_TARGETS :=

include $(wildcard dv/unit/*/unit.mk)
include dv/top.mk
include dv/murphi/model.mk
include dv/mutants/mutants.mk
include dv/mutants/equiv/equiv.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

TEST_TARGETS += test-top

.PHONY: all test lint elab
all: lint test elab

test: $(TEST_TARGETS)

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------

# Commands that CI runs, besides make, the compilers and Python. A missing one
# fails CI before any check starts.
CI_TOOLS := verilator verilator_coverage slang yosys yosys-abc sby yices-smt2 $(TOOL_COMMANDS)

# The longest runs of make test and their builds, which CI starts ahead of
# the rest. make starts a target whose prerequisite is still being built only
# after it has started every other target it can, so .ci/run makes the
# builds first, beside lint and the elaboration check, and the runs then
# start at once.
CI_BUILDS := $(TOP_DIR)/$(PERF_CONFIG)/Vtb_noc $(TOP_DIR)/16x16/Vtb_noc $(TOP_DIR)/16x16n/Vtb_noc
CI_FIRST  := $(TOP_DIR)/$(PERF_CONFIG)/perf_uniform.result \
             $(TOP_DIR)/$(PERF_CONFIG)/perf_transpose.result \
             $(foreach test,$(TOP_TESTS_16x16),$(TOP_DIR)/16x16/$(test).result) \
             $(foreach test,$(TOP_TESTS_16x16n),$(TOP_DIR)/16x16n/$(test).result)

.PHONY: tools-check ci-builds ci-first
tools-check:
	@missing=; \
	  for tool in $(CI_TOOLS); do command -v $$tool > /dev/null || missing="$$missing $$tool"; done; \
	  yosys -qp 'help read_slang' > /dev/null 2>&1 || missing="$$missing yosys-read_slang"; \
	  test -z "$$missing" || { echo "missing tools:$$missing" >&2; exit 1; }

ci-builds: $(CI_BUILDS)

ci-first: $(CI_FIRST)

# ----------------------------------------------------------------------------
# Lint: every shipped build under both linters
# ----------------------------------------------------------------------------

# The array is identical tiles, so Verilator and the elaboration check take
# one tile per build and the whole array only at the small sizes; slang, which
# is fast, takes the whole array of every build. The array of 1x1 and 2x2
# holds the same tile module with the same parameters as their tile top, so
# those two builds are checked through their array alone.
NOC_CHECK_CONFIGS  := 1x1 2x2
TILE_CHECK_CONFIGS := $(filter-out $(NOC_CHECK_CONFIGS),$(CONFIGS))
TILE_FILES         := $(call flist,rtl/wn_tile.f)

LINT_TARGETS := $(addprefix lint-,$(CONFIGS)) $(addprefix lint-noc-,$(NOC_CHECK_CONFIGS))

lint: $(LINT_TARGETS)

lint-noc-%:
	verilator --lint-only -Wall $(CFG_$*) $(INCLUDES) rtl/lint/verilator.vlt \
	  $(NOC_FILES) $(MODEL_FILES) --top-module wn_noc_top

lint-%:
	$(if $(filter $*,$(TILE_CHECK_CONFIGS)),verilator --lint-only -Wall $(CFG_$*) $(INCLUDES) \
	  rtl/lint/verilator.vlt $(TILE_FILES) $(MODEL_FILES) --top-module wn_tile_top)
	slang --quiet $(CFG_$*) $(INCLUDES) $(NOC_FILES) $(MODEL_FILES) --top wn_noc_top

# ----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------

ELAB_TARGETS := $(addprefix elab-,$(TILE_CHECK_CONFIGS)) $(addprefix elab-noc-,$(NOC_CHECK_CONFIGS))

elab: $(ELAB_TARGETS)

elab-noc-%:
	$(call elab_run,wn_noc_top,$(MODEL_FILES),$(CFG_$*) $(INCLUDES) $(NOC_FILES))

elab-%:
	$(call elab_run,wn_tile_top,$(MODEL_FILES),$(CFG_$*) $(INCLUDES) $(TILE_FILES))

# ----------------------------------------------------------------------------
# Synthesis, layout and equivalence
# ----------------------------------------------------------------------------

include syn/syn.mk
include dv/gate/gate.mk
