# ============================================================================
# coverage.mk : line and branch coverage of the RTL
# ============================================================================

COV_DIR       := $(BUILD)/coverage
COV_VFLAGS    := $(VFLAGS) --coverage-line --coverage-user -j $(JOBS) dv/coverage/coverage.vlt
COV_DEPS      := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/include/*.svh \
                   $(ROOT)/dv/*/*.sv $(ROOT)/dv/*/*/*.sv $(ROOT)/dv/model/*) \
                 $(ROOT)/dv/coverage/coverage.mk
COV_THRESHOLD := 90
COV_REPORT    := $(COV_DIR)/report.txt
COV_PLAN      := $(ROOT)/dv/coverage/cover_points.txt

# The tile model is a few hundred megabytes of C++, so it is compiled unoptimized
COV_TOP_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# ----------------------------------------------------------------------------
# Unit testbenches: top, sources and run arguments, as their own unit tests
# ----------------------------------------------------------------------------

COV_SEED := +verilator+rand+reset+2 +verilator+seed+

COV_TOP_ram     := tb_ram
COV_SRC_ram     := -f $(ROOT)/rtl/sim_models.f $(RAM_SOURCES)
COV_ARGS_ram_1  := $(COV_SEED)1

COV_TOP_inbuf    := tb_inbuf
COV_SRC_inbuf    := -f $(ROOT)/rtl/sim_models.f $(INBUF_SOURCES)
COV_ARGS_inbuf_1 := $(COV_SEED)1

COV_TOP_link    := tb_link
COV_SRC_link    := $(LINK_SRCS)
COV_ARGS_link_1 := $(COV_SEED)1

COV_TOP_qos    := tb_qos
COV_SRC_qos    := $(QOS_SRCS)
COV_ARGS_qos_1 := $(COV_SEED)1

COV_TOP_route    := tb_route
COV_SRC_route    := $(ROUTE_SRCS)
COV_ARGS_route_1 := $(COV_SEED)1

COV_TOP_xbar    := tb_xbar
COV_SRC_xbar    := $(XBAR_SRCS)
COV_ARGS_xbar_1 := $(COV_SEED)1

COV_TOP_csr    := tb_csr
COV_SRC_csr    := -CFLAGS -I$(ROOT)/sw $(CSR_SRCS)
COV_ARGS_csr_1 := $(COV_SEED)1

COV_TOP_cdc    := tb_cdc
COV_SRC_cdc    := -f $(ROOT)/rtl/sim_models.f $(CDC_SOURCES)
COV_ARGS_cdc_1 := $(COV_SEED)7

COV_TOP_targ    := tb_ni_targ
COV_SRC_targ    := -f $(ROOT)/rtl/sim_models.f $(TARG_SOURCES)
COV_ARGS_targ_1 := $(COV_SEED)3

COV_TOP_rob    := tb_rob
COV_SRC_rob    := -f $(ROOT)/rtl/sim_models.f $(ROB_RTL) $(ROOT)/dv/unit/rob/tb_rob.sv
COV_ARGS_rob_1 := +seed=1 $(COV_SEED)1
COV_ARGS_rob_2 := +perf=1 +bursts=400 +seed=1

COV_TOP_robacks    := tb_rob_acks
COV_SRC_robacks    := -f $(ROOT)/rtl/sim_models.f $(ROB_RTL) $(ROOT)/dv/unit/rob/tb_rob_acks.sv
COV_ARGS_robacks_1 := +seed=8 $(COV_SEED)8

COV_TOP_cdcreset    := tb_cdc_reset
COV_SRC_cdcreset    := -f $(ROOT)/rtl/sim_models.f $(filter-out %/tb_cdc.sv,$(CDC_SOURCES)) \
                       $(ROOT)/dv/unit/cdc/tb_cdc_reset.sv
COV_ARGS_cdcreset_1 := $(COV_SEED)11

COV_TOP_targnetrst    := tb_ni_targ_netrst
COV_SRC_targnetrst    := -f $(ROOT)/rtl/sim_models.f $(filter-out %/tb_ni_targ.sv,$(TARG_SOURCES)) \
                         $(ROOT)/dv/unit/cdc/tb_ni_targ_netrst.sv
COV_ARGS_targnetrst_1 := $(COV_SEED)5

# The multicast tree testbench (tb_mctree) is left out, because Verilator
# stops on duplicate declarations in two of its foreach loops when building it
# for coverage. The top-level multicast tests measure the split and the route.
COV_UNITS := ram inbuf link qos route xbar csr cdc cdcreset targ targnetrst rob robacks
COV_RUNS  := ram_1 inbuf_1 link_1 qos_1 route_1 xbar_1 csr_1 cdc_1 cdcreset_1 targ_1 \
             targnetrst_1 rob_1 rob_2 robacks_1

# ----------------------------------------------------------------------------
# Router testbench: the runs of its unit test on a subset of configurations
# ----------------------------------------------------------------------------

COV_ROUTER_CONFIGS ?= single t3x3 vc2 link2 rsp4x4

cov_field = $(word $(2),$(subst :, ,$(1)))

define COV_ROUTER_CONFIG
COV_TOP_router_$(1) := tb_router
COV_SRC_router_$(1) := -Idv/router -f rtl/wn_router.f -f rtl/sim_models.f $(ROUTER_TB) \
                       $(ROUTER_CFG_$(1))
COV_UNITS += router_$(1)
endef

define COV_ROUTER_RUN
COV_ARGS_router_$(call cov_field,$(1),1)_$(call cov_field,$(1),2)_$(call cov_field,$(1),3) := \
  +test=$(call cov_field,$(1),2) +seed=$(call cov_field,$(1),3) \
  +packets=$(call cov_field,$(1),4) \
  $(if $(call cov_field,$(1),5),$(COV_SEED)$(call cov_field,$(1),3))
COV_RUNS += router_$(call cov_field,$(1),1)_$(call cov_field,$(1),2)_$(call cov_field,$(1),3)
endef

$(foreach config,$(COV_ROUTER_CONFIGS),$(eval $(call COV_ROUTER_CONFIG,$(config))))
$(foreach run,$(ROUTER_RUNS),$(if $(filter $(call cov_field,$(run),1),$(COV_ROUTER_CONFIGS)), \
  $(eval $(call COV_ROUTER_RUN,$(run)))))

# ----------------------------------------------------------------------------
# Top-level harness
# ----------------------------------------------------------------------------

# The harness writes its data only when built with coverage, so a run that
# leaves no data file is counted as failed. The 2x2 build runs the multicast,
# reset, register and QoS tests. The 2x3 list adds link stages, two multicast
# VCs and 512-bit AXI with COV_TOP_CONFIGS="2x2 2x3".
COV_TOP_CONFIGS ?= 2x2

COV_TOP_TESTS_2x2 ?= reset_slow_target regs mcast_hold qos_rate reset_response_crossing \
                     multi_packet mcast_random mcast_directed mcast_storm backpressure \
                     reset_mid_packet reset_tile_targ mcast_dateline random_mixed reset_net \
                     reset_tile_init narrow slverr same_id reorder reset decerr power_on
COV_TOP_TESTS_2x3 ?= smoke same_id random_mixed

define COV_TOP_CONFIG
COV_TOP_top_$(1)  := tb_noc
COV_MODE_top_$(1) := --cc --exe --build
COV_SRC_top_$(1)  := -CFLAGS -std=c++17 -CFLAGS -I$(ROOT)/dv/model $(COV_TOP_OPT) \
                     $(TOP_DEFINES_$(1)) $(TOP_RTL) $(TOP_SV) $(TOP_CPP)
COV_UNITS += top_$(1)
$(foreach test,$(COV_TOP_TESTS_$(1)),$(eval COV_ARGS_top_$(1)_$(test) := \
  +test=$(ROOT)/dv/tests/cases/$(test).test $(COV_SEED)$(TOP_SEED) $(TOP_RUNARGS_$(1))))
COV_RUNS += $(foreach test,$(COV_TOP_TESTS_$(1)),top_$(1)_$(test))
endef

$(foreach config,$(COV_TOP_CONFIGS),$(eval $(call COV_TOP_CONFIG,$(config))))

# ----------------------------------------------------------------------------
# Builds and runs
# ----------------------------------------------------------------------------

# A run's build is the longest unit name that prefixes it
cov_build = $(lastword $(sort $(foreach unit,$(COV_UNITS),$(if $(filter $(unit)_%,$(1)),$(unit)))))

define COV_BUILD_RULE
$(COV_DIR)/$(1)/built: $(COV_DEPS)
	@mkdir -p $(COV_DIR)/$(1)
	@rm -f $(COV_DIR)/$(1)/Vtb
	@echo "coverage build $(1)"
	@verilator $(or $(COV_MODE_$(1)),--binary) $(COV_VFLAGS) --top-module $(COV_TOP_$(1)) \
	  --Mdir $(COV_DIR)/$(1)/obj -o ../Vtb $(COV_SRC_$(1)) > $(COV_DIR)/$(1)/build.log 2>&1 \
	  && touch $$@ \
	  || { echo "coverage build $(1) failed:"; tail -n 20 $(COV_DIR)/$(1)/build.log; }
endef

define COV_RUN_RULE
$(COV_DIR)/$(2)/$(1).result: $(COV_DIR)/$(2)/built
	@rm -f $(COV_DIR)/$(2)/$(1).dat
	@cd $(COV_DIR)/$(2) && \
	  if [ -x Vtb ] && timeout 900 ./Vtb $(COV_ARGS_$(1)) \
	       +verilator+coverage+file+$(1).dat > $(1).log 2>&1 && [ -s $(1).dat ]; \
	  then echo "PASS $(1)" > $$@; else echo "FAIL $(1)" > $$@; fi
	@cat $$@
endef

$(foreach unit,$(COV_UNITS),$(eval $(call COV_BUILD_RULE,$(unit))))
$(foreach run,$(COV_RUNS),$(eval $(call COV_RUN_RULE,$(run),$(call cov_build,$(run)))))

# The long top-level runs go first
COV_RESULTS  := $(foreach run,$(filter top_%,$(COV_RUNS)) $(filter-out top_%,$(COV_RUNS)), \
                  $(COV_DIR)/$(call cov_build,$(run))/$(run).result)
COV_TOP_LOGS := $(foreach run,$(filter top_%,$(COV_RUNS)),$(COV_DIR)/$(call cov_build,$(run))/$(run).log)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------

# The report is written even when a run failed. Then the target fails, as
# it does when the report cannot be made. Below the threshold it fails only
# with COVERAGE_STRICT=1.
.PHONY: coverage coverage-build coverage-clean
coverage-build: $(foreach unit,$(filter top_%,$(COV_UNITS)) $(filter-out top_%,$(COV_UNITS)), \
                  $(COV_DIR)/$(unit)/built)

coverage: $(COV_RESULTS)
	@rm -f $(COV_DIR)/merged.dat $(COV_REPORT)
	@verilator_coverage --write $(COV_DIR)/merged.dat \
	  $(wildcard $(foreach run,$(COV_RUNS),$(COV_DIR)/$(call cov_build,$(run))/$(run).dat))
	@python3 dv/coverage/coverage_report.py $(COV_DIR)/merged.dat --root $(ROOT) \
	  --exclude dv/coverage/exclusions.txt --threshold $(COV_THRESHOLD) \
	  --plan $(COV_PLAN) --logs $(COV_TOP_LOGS) \
	  $(if $(filter 1,$(COVERAGE_STRICT)),--strict) > $(COV_REPORT).tmp; \
	  status=$$?; cat $(COV_REPORT).tmp; \
	  { echo; echo "Runs:"; cat $(COV_RESULTS); } >> $(COV_REPORT).tmp; \
	  mv $(COV_REPORT).tmp $(COV_REPORT); \
	  fail=$$(cat $(COV_RESULTS) | grep -c '^FAIL'); \
	  echo "coverage: $(words $(COV_RUNS)) runs, $$fail failed, report in $(COV_REPORT)"; \
	  test $$status -eq 0 && test $$fail -eq 0

coverage-clean:
	rm -rf $(COV_DIR)
