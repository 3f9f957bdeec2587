# ============================================================================
# top.mk : top-level testbench builds, CI tests and performance runs
# ============================================================================

TOP_DIR     := $(BUILD)/top
TOP_SEED    ?= 1
TOP_CONFIGS := 8x8 4x4 1x7 3x5 16x16 2x2 1x1

# The targets are measured on the default configuration, and the same runs
# with tile_sync set are figures of that mode for make perf
PERF_CONFIG := perf8x8async
PERF_SYNC   := perf8x8

TOP_CPP := $(wildcard $(ROOT)/dv/model/*.cpp)
TOP_HDR := $(wildcard $(ROOT)/dv/model/*.h)

# Port checkers bound into every router of the network. The throughput builds
# run without assertions, and the 16x16 build is already the longest, so
# they go without the checkers.
TOP_CHECKERS    ?= $(ROOT)/dv/formal/fv_router_check.sv $(ROOT)/dv/formal/fv_bind_router.sv
TOP_NO_CHECKERS ?= 16x16 $(PERF_CONFIG) $(PERF_SYNC) $(PERF_VARIANTS)
top_checkers     = $(if $(filter $(1),$(TOP_NO_CHECKERS)),,$(TOP_CHECKERS))

TOP_SV  := $(ROOT)/dv/tb/tb_dpi_pkg.sv \
           $(ROOT)/dv/tb/tb_credit_check.sv \
           $(ROOT)/dv/tb/tb_hs_check.sv \
           $(ROOT)/dv/tb/tb_inj_count.sv \
           $(ROOT)/dv/tb/tb_stall_monitor.sv \
           $(ROOT)/dv/tb/tb_noc.sv
TOP_RTL ?= -f $(ROOT)/rtl/sim_models.f -f $(ROOT)/rtl/wn_noc.f
TOP_DEPS = $(TOP_CPP) $(TOP_HDR) $(TOP_SV) $(TOP_CHECKERS) $(wildcard $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*.f)

# Builds with the design's assertions go without the model optimisation,
# which gains nothing on the simulator's assertion engine and takes most of
# the build. A build without assertions sets -O2 in TOP_VFLAGS_<build>.
TOP_VFLAGS_EXTRA ?=

# The harness must also build with plain Verilator, so only shared options go here
TOP_VFLAGS := $(VFLAGS) $(TOP_VFLAGS_EXTRA) --cc --exe --build -j 4 --top-module tb_noc \
              -CFLAGS -std=c++17 -CFLAGS -I$(ROOT)/dv/model

# Every top-level build compiles the same harness files, which ccache shares
# between them where it is installed (CI installs it)
TOP_OBJCACHE ?= $(shell command -v ccache 2> /dev/null)

# Throughput variants add themselves here and get build rules, but no CI tests
PERF_VARIANTS :=

include $(wildcard $(ROOT)/dv/configs/*.mk)

# ----------------------------------------------------------------------------
# One build per configuration, one result file per test
# ----------------------------------------------------------------------------

define TOP_CONFIG_RULES
$(TOP_DIR)/$(1)/Vtb_noc: $(TOP_DEPS) $(ROOT)/dv/configs/$(1).mk
	@mkdir -p $$(@D)
	@echo "build  top $(1)"
	@cd $(ROOT) && OBJCACHE=$(TOP_OBJCACHE) $$(call top_verilate,$(1)) $(TOP_VFLAGS) $(TOP_VFLAGS_$(1)) \
	  $(TOP_DEFINES_$(1)) --Mdir $$(@D) -o Vtb_noc \
	  $(TOP_RTL) $(TOP_SV) $$(call top_checkers,$(1)) $(TOP_CPP) > $$(@D)/build.txt 2>&1 || \
	  { tail -n 40 $$(@D)/build.txt; exit 1; }

$(TOP_DIR)/$(1)/%.result: $(TOP_DIR)/$(1)/Vtb_noc $(ROOT)/dv/tests/cases/%.test
	@start=$$$$(date +%s); \
	  $$(TOP_WRAP) $$< +test=$(ROOT)/dv/tests/cases/$$*.test +verilator+rand+reset+2 \
	  +verilator+seed+$(TOP_SEED) $(TOP_RUNARGS_$(1)) $$(call cov_top_data,$(1),$$(@:.result=.dat)) \
	  > $$(@D)/$$*.txt 2>&1; \
	  echo "$$$$? $(1) $$* $$$$(($$$$(date +%s) - start))" > $$@

.PHONY: top-build-$(1)
top-build-$(1): $(TOP_DIR)/$(1)/Vtb_noc
endef

$(foreach config,$(sort $(TOP_CONFIGS) $(PERF_CONFIG) $(PERF_SYNC) $(PERF_VARIANTS)), \
  $(eval $(call TOP_CONFIG_RULES,$(config))))

# ----------------------------------------------------------------------------
# CI set and performance runs
# ----------------------------------------------------------------------------

TOP_ALL      := $(foreach config,$(TOP_CONFIGS), \
                  $(foreach test,$(TOP_TESTS_$(config)),$(TOP_DIR)/$(config)/$(test).result))

# Runs of a few processor minutes each, listed longest first and started
# ahead of the others, so that a two-core run does not end on one of them
TOP_LONG     := 4x4/mcast_hold 8x8/mcast_hold_short 3x5/mcast_random 8x8/mcast_random_short \
                4x4/mcast_random 4x4/reset_mid_packet 4x4/reset_tile_targ 8x8/random_full \
                2x3/widths 8x8/mcast_broadcast 4x4/saturate_mixed 4x4/write_stream \
                4x4/mcast_storm 3x2/widths 8x8/smoke 3x5/err_capture
TOP_FIRST    := $(foreach run,$(TOP_LONG),$(filter $(TOP_DIR)/$(run).result,$(TOP_ALL)))
TOP_RESULTS  := $(TOP_FIRST) $(filter-out $(TOP_FIRST),$(TOP_ALL))
PERF_CI      := $(TOP_DIR)/$(PERF_CONFIG)/perf_latency.result \
                $(TOP_DIR)/$(PERF_CONFIG)/perf_uniform.result \
                $(TOP_DIR)/$(PERF_CONFIG)/perf_transpose.result \
                $(TOP_DIR)/$(PERF_CONFIG)/perf_broadcast.result
PERF_RESULTS := $(PERF_CI) \
                $(foreach test,perf_latency perf_uniform perf_transpose perf_broadcast \
                  perf_mcast_stream perf_mixed,$(TOP_DIR)/$(PERF_SYNC)/$(test).result)

# A prefix for every run, such as a timer (TOP_WRAP='/usr/bin/time -o $@.cpu')
TOP_WRAP ?=

# Failing tests listed in the known issues, as <config>/<test>. They still run
# and print their errors, but do not fail the target.
TOP_KNOWN_FAIL ?= 4x4/qos_priority_load \
                  perf8x8async/perf_latency perf8x8async/perf_broadcast \
                  perf8x8async/perf_harvest_latency

TOP_SUMMARY = awk -v known=" $(TOP_KNOWN_FAIL) " \
                  '{ ok = $$1 == 0; listed = index(known, " " $$2 "/" $$3 " ") > 0; \
                     if (!ok && !listed) bad++; \
                     printf "  %-12s %-22s %-20s %5s s\n", $$2, $$3, \
                       ok ? "PASS" : listed ? "FAIL (known issue)" : "FAIL", $$4 } \
                   END { exit bad ? 1 : 0 }'

# Errors of failed tests, then the figures of the performance runs
TOP_REPORT = for result in $(1); do \
	       log=$${result%.result}.txt; \
	       case $$result in */perf_*) sed -n '/^make perf/,/^COVER/p' $$log | grep -v '^COVER';; esac; \
	       if [ "$$(cut -d' ' -f1 $$result)" != 0 ]; then grep -m 3 '^ERROR' $$log; fi; \
	     done; true

# Register header against the map that the register test uses
.PHONY: test-regs-header
test-regs-header:
	@mkdir -p $(TOP_DIR)
	@gcc -std=c99 -O1 -Wall -Wextra -pedantic -Werror -I$(ROOT)/sw -I$(ROOT)/dv/model \
	  $(ROOT)/dv/sw/wn_regs_check.c -o $(TOP_DIR)/wn_regs_check
	@$(TOP_DIR)/wn_regs_check

.PHONY: test-top perf
test-top: test-regs-header $(TOP_RESULTS) $(PERF_CI)
	@echo "make test-top : results (logs in $(TOP_DIR)/<config>/<test>.txt)"
	@$(call TOP_REPORT,$(filter %.result,$^))
	@cat $(filter %.result,$^) | $(TOP_SUMMARY)

perf: $(PERF_RESULTS)
	@$(call TOP_REPORT,$^)
	@cat $^ | $(TOP_SUMMARY)
