# ============================================================================
# unit.mk : link pipeline unit test
# ============================================================================

LINK_DIR  := $(BUILD)/unit/link
LINK_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
             $(ROOT)/rtl/router/wn_link.sv \
             $(ROOT)/dv/unit/link/tb_link.sv

.PHONY: test-link
test-link:
	mkdir -p $(LINK_DIR)
	$(call unit_verilate,link) $(VFLAGS) --binary --top-module tb_link --Mdir $(LINK_DIR) \
	  -o tb_link $(LINK_SRCS)
	$(LINK_DIR)/tb_link +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,link)

TEST_TARGETS += test-link
