# ============================================================================
# unit.mk : router and small torus tests
# ============================================================================

ROUTER_BUILD := $(BUILD)/router

# Port checkers bound into every router of the testbench
ROUTER_CHECKERS ?= dv/formal/fv_router_check.sv dv/formal/fv_bind_router.sv

ROUTER_TB := dv/unit/mctree/tb_mctree_ref_pkg.sv \
             dv/router/tb_router_pkg.sv \
             dv/router/tb_inject.sv \
             dv/router/tb_receive.sv \
             dv/router/tb_monitor.sv \
             dv/router/tb_router.sv \
             $(ROUTER_CHECKERS)

ROUTER_RTL := rtl/wn_router.f rtl/sim_models.f \
              $(wildcard rtl/include/*.svh rtl/common/*.sv rtl/router/*.sv rtl/macro_models/*.sv)

# ----------------------------------------------------------------------------
# Configurations, as testbench defines
# ----------------------------------------------------------------------------

ROUTER_CFG_single  := -DTB_SINGLE=1
ROUTER_CFG_single2 := -DTB_SINGLE=1 -DTB_FLIT=128 -DTB_VC_ADAPTIVE=2 -DTB_VC_ESCAPE=2 \
                      -DTB_VC_MCAST=2 -DTB_BUF_PACKETS=8
ROUTER_CFG_ring8x1 := -DTB_NUM_X=8 -DTB_NUM_Y=1
ROUTER_CFG_ring1x8 := -DTB_NUM_X=1 -DTB_NUM_Y=8
ROUTER_CFG_t3x3    := -DTB_NUM_X=3 -DTB_NUM_Y=3
ROUTER_CFG_t4x4    := -DTB_NUM_X=4 -DTB_NUM_Y=4
ROUTER_CFG_rsp4x4  := -DTB_NUM_X=4 -DTB_NUM_Y=4 -DTB_VC_MCAST=0
ROUTER_CFG_f128    := -DTB_NUM_X=3 -DTB_NUM_Y=3 -DTB_FLIT=128
ROUTER_CFG_f512    := -DTB_NUM_X=3 -DTB_NUM_Y=3 -DTB_FLIT=512
ROUTER_CFG_vc2     := -DTB_NUM_X=4 -DTB_NUM_Y=4 -DTB_VC_ADAPTIVE=2 -DTB_VC_ESCAPE=2
ROUTER_CFG_buf8    := -DTB_NUM_X=3 -DTB_NUM_Y=3 -DTB_BUF_PACKETS=8
ROUTER_CFG_link1   := -DTB_NUM_X=4 -DTB_NUM_Y=4 -DTB_LINK_STAGES=1
ROUTER_CFG_link2   := -DTB_NUM_X=3 -DTB_NUM_Y=3 -DTB_LINK_STAGES=2
ROUTER_CFG_t2x3    := -DTB_NUM_X=2 -DTB_NUM_Y=3
ROUTER_CFG_t1x5    := -DTB_NUM_X=1 -DTB_NUM_Y=5
ROUTER_CFG_ring16  := -DTB_NUM_X=16 -DTB_NUM_Y=1
ROUTER_CFG_big     := -DTB_NUM_X=3 -DTB_NUM_Y=3 -DTB_FLIT=128 -DTB_VC_ADAPTIVE=2 \
                      -DTB_VC_ESCAPE=2 -DTB_VC_MCAST=2 -DTB_BUF_PACKETS=8 -DTB_LINK_STAGES=2

# ----------------------------------------------------------------------------
# Runs: configuration:test:seed:packets per source, and x to start from a
# random register state
# ----------------------------------------------------------------------------

ROUTER_RUNS := single:race:1:0 \
               single:priority_body:1:0 \
               single:priority_head:1:0 \
               single:stream:1:0 \
               single:starve:1:0 \
               single:random:1:150 \
               single:random:2:150 \
               single:random:3:150:x \
               single:reset:1:100 \
               single:mc_block:1:0 \
               single:mc_random:1:150 \
               single:mc_random:2:150:x \
               single:mc_starve:1:0 \
               single:one_flit_train:1:0 \
               single:admit_hold:1:0 \
               single2:admit_hold:1:0 \
               single2:claim:1:0 \
               single:mc_order:1:0 \
               single2:mc_block:1:0 \
               single2:mc_random:1:150 \
               single2:random:1:100 \
               ring8x1:ring_escape:1:150 \
               ring8x1:random:1:150 \
               ring8x1:latency:1:0 \
               ring8x1:reset:1:60 \
               ring1x8:ring_escape:1:150 \
               t3x3:random:1:200 \
               t3x3:random:2:150:x \
               t3x3:latency:1:0 \
               t3x3:reset:1:80 \
               t4x4:random:1:150 \
               t4x4:latency:1:0 \
               t4x4:hotspot:1:15 \
               rsp4x4:random:1:150 \
               f128:random:1:150 \
               f128:latency:1:0 \
               f512:random:1:150 \
               vc2:random:1:150 \
               buf8:random:1:150 \
               link1:random:1:120 \
               link1:latency:1:0 \
               link2:random:1:200 \
               link2:latency:1:0 \
               t2x3:random:1:150 \
               t2x3:latency:1:0 \
               t1x5:random:1:150 \
               t1x5:latency:1:0 \
               ring16:random:1:60 \
               ring16:latency:1:0 \
               big:random:1:150 \
               big:latency:1:0 \
               t3x3:mc_tree:1:40 \
               t3x3:mc_tree:2:40:x \
               t3x3:mc_stuck:1:0 \
               t4x4:mc_tree:1:30 \
               t4x4:mc_broadcast:1:0 \
               t2x3:mc_tree:1:40 \
               t2x3:mc_broadcast:1:0 \
               t1x5:mc_tree:1:40 \
               ring8x1:mc_tree:1:40 \
               f128:mc_tree:1:40 \
               f512:mc_tree:1:40 \
               link2:mc_tree:1:40 \
               big:mc_tree:1:40 \
               big:mc_broadcast:1:0 \
               big:mc_stuck:1:0 \
               single:red_partial:1:150 \
               single:red_partial:2:150:x \
               single2:red_partial:1:100 \
               single:red_mc:1:150 \
               single2:red_mc:1:100 \
               t3x3:red_random:1:150 \
               t3x3:red_tree:1:40 \
               t4x4:red_tree:1:30 \
               big:red_tree:1:40

ROUTER_CONFIGS := $(sort $(foreach run,$(ROUTER_RUNS),$(word 1,$(subst :, ,$(run)))))

router_field  = $(word $(2),$(subst :, ,$(1)))
router_result = $(ROUTER_BUILD)/$(call router_field,$(1),1)/$(call router_field,$(1),2)-$(call router_field,$(1),3).result

# ----------------------------------------------------------------------------
# Build, one simulator binary per configuration
# ----------------------------------------------------------------------------

# A failed build leaves no binary, and its runs are then counted as failed
define ROUTER_BUILD_RULE
$(ROUTER_BUILD)/$(1)/built: $(ROUTER_TB) $(ROUTER_RTL) dv/unit/router/unit.mk
	@mkdir -p $(ROUTER_BUILD)/$(1)
	@rm -f $(ROUTER_BUILD)/$(1)/Vtb_router
	@echo "build router testbench $(1)"
	@$$(call unit_verilate,router_$(1)) --binary $(VFLAGS) --top-module tb_router -Idv/router \
	  -Mdir $(ROUTER_BUILD)/$(1)/obj -o ../Vtb_router \
	  -f rtl/wn_router.f -f rtl/sim_models.f $(ROUTER_TB) $(ROUTER_CFG_$(1)) \
	  > $(ROUTER_BUILD)/$(1)/build.log 2>&1 \
	  || { echo "build of router testbench $(1) failed:"; tail -n 30 $(ROUTER_BUILD)/$(1)/build.log; }
	@touch $$@
endef

$(foreach cfg,$(ROUTER_CONFIGS),$(eval $(call ROUTER_BUILD_RULE,$(cfg))))

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# The testbench's cycle limit ends a run that makes no progress. The
# wall-clock limit only catches a simulator that stops advancing, and is
# long, because a loaded two-core machine runs mc_stuck for over 600 s.
define ROUTER_RUN_RULE
$(call router_result,$(1)): $(ROUTER_BUILD)/$(call router_field,$(1),1)/built router-force
	@cd $(ROUTER_BUILD)/$(call router_field,$(1),1) && \
	  if [ -x Vtb_router ] && timeout 3600 ./Vtb_router +test=$(call router_field,$(1),2) \
	       +seed=$(call router_field,$(1),3) +packets=$(call router_field,$(1),4) \
	       $(if $(call router_field,$(1),5),+verilator+rand+reset+2 +verilator+seed+$(call router_field,$(1),3)) \
	       $$(call cov_data,router_$(call router_field,$(1),1),router_$(subst :,_,$(1))) \
	       > $(call router_field,$(1),2)-$(call router_field,$(1),3).log 2>&1; \
	  then echo "PASS $(1)" > $$@; \
	  else echo "FAIL $(1)" > $$@; fi
	@cat $$@
endef

$(foreach run,$(ROUTER_RUNS),$(eval $(call ROUTER_RUN_RULE,$(run))))

.PHONY: test-router router-force
router-force:

test-router: $(foreach run,$(ROUTER_RUNS),$(call router_result,$(run)))
	@pass=$$(cat $^ | grep -c '^PASS'); fail=$$(cat $^ | grep -c '^FAIL'); \
	  echo "router tests:"; cat $^ | grep '^FAIL' || true; \
	  echo "$$pass passed, $$fail failed"; \
	  test $$fail -eq 0

TEST_TARGETS += test-router
