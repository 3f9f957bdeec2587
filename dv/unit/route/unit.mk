# ============================================================================
# unit.mk : route unit test
# ============================================================================

ROUTE_DIR  := $(BUILD)/unit/route
ROUTE_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
              $(ROOT)/rtl/router/wn_route.sv \
              $(ROOT)/dv/unit/route/tb_route_ref_pkg.sv \
              $(ROOT)/dv/unit/route/tb_route.sv

.PHONY: test-route
test-route:
	mkdir -p $(ROUTE_DIR)
	$(call unit_verilate,route) $(VFLAGS) --binary --top-module tb_route --Mdir $(ROUTE_DIR) \
	  -o tb_route $(ROUTE_SRCS)
	$(ROUTE_DIR)/tb_route +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,route)

TEST_TARGETS += test-route
