# ============================================================================
# unit.mk : multicast split, route and header rewrite test
# ============================================================================

MCTREE_DIR  := $(BUILD)/unit/mctree
MCTREE_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
               $(ROOT)/rtl/router/wn_route.sv \
               $(ROOT)/rtl/router/wn_mc_route.sv \
               $(ROOT)/rtl/router/wn_mc_next.sv \
               $(ROOT)/rtl/router/wn_xbar.sv \
               $(ROOT)/rtl/ni/wn_mc_split.sv \
               $(ROOT)/dv/unit/mctree/tb_mctree_ref_pkg.sv \
               $(ROOT)/dv/unit/mctree/tb_mctree.sv

# The build with coverage counters runs the 128-bit configurations alone,
# in a folder of its own, beside the simulator's run of every configuration
MCTREE_COV_DIR := $(BUILD)/unit/mctree_cov

.PHONY: test-mctree test-mctree-cov
test-mctree:
	mkdir -p $(MCTREE_DIR)
	$(SIM_VERILATE) $(VFLAGS) --binary --top-module tb_mctree --Mdir $(MCTREE_DIR) \
	  -o tb_mctree $(MCTREE_SRCS)
	$(MCTREE_DIR)/tb_mctree +verilator+rand+reset+2 +verilator+seed+1

test-mctree-cov:
	mkdir -p $(MCTREE_COV_DIR)
	$(call unit_verilate,mctree_cov) $(VFLAGS) --binary --top-module tb_mctree \
	  --Mdir $(MCTREE_COV_DIR) -o tb_mctree +define+TB_MCTREE_NARROW $(MCTREE_SRCS)
	$(MCTREE_COV_DIR)/tb_mctree +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,mctree_cov)

TEST_TARGETS += test-mctree
