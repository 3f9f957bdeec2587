# ============================================================================
# unit.mk : crossbar unit test
# ============================================================================

XBAR_DIR  := $(BUILD)/unit/xbar
XBAR_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
             $(ROOT)/rtl/router/wn_route.sv \
             $(ROOT)/rtl/router/wn_mc_route.sv \
             $(ROOT)/rtl/router/wn_mc_next.sv \
             $(ROOT)/rtl/router/wn_xbar.sv \
             $(ROOT)/dv/unit/route/tb_route_ref_pkg.sv \
             $(ROOT)/dv/unit/mctree/tb_mctree_ref_pkg.sv \
             $(ROOT)/dv/unit/xbar/tb_xbar.sv

.PHONY: test-xbar
test-xbar:
	mkdir -p $(XBAR_DIR)
	$(call unit_verilate,xbar) $(VFLAGS) --binary --top-module tb_xbar --Mdir $(XBAR_DIR) \
	  -o tb_xbar $(XBAR_SRCS)
	$(XBAR_DIR)/tb_xbar +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,xbar)

TEST_TARGETS += test-xbar
