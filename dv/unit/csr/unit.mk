# ============================================================================
# unit.mk : register block unit test and header check
# ============================================================================

CSR_DIR  := $(BUILD)/unit/csr
CSR_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
            $(ROOT)/rtl/common/wn_sync.sv \
            $(ROOT)/rtl/ni/wn_red_role.sv \
            $(ROOT)/rtl/ni/wn_csr_red.sv \
            $(ROOT)/rtl/ni/wn_csr.sv \
            $(ROOT)/dv/unit/csr/tb_csr.sv \
            $(ROOT)/dv/unit/csr/wn_regs_lookup.c

.PHONY: test-csr
test-csr:
	mkdir -p $(CSR_DIR)
	printf '#include "wn_regs.h"\nint wn_regs_unit;\n' | \
	  gcc -fsyntax-only -std=c99 -Wall -Wextra -pedantic -Werror -I$(ROOT)/sw -x c -
	$(call unit_verilate,csr) $(VFLAGS) --binary --top-module tb_csr --Mdir $(CSR_DIR) \
	  -CFLAGS -I$(ROOT)/sw -o tb_csr $(CSR_SRCS)
	$(CSR_DIR)/tb_csr +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,csr)

# The build with counters runs the first configuration alone, in a folder of
# its own, beside the simulator's run of every configuration
CSR_COV_DIR := $(BUILD)/unit/csr_cov

.PHONY: test-csr-cov
test-csr-cov:
	mkdir -p $(CSR_COV_DIR)
	$(call unit_verilate,csr_cov) $(VFLAGS) --binary --top-module tb_csr --Mdir $(CSR_COV_DIR) \
	  -CFLAGS -I$(ROOT)/sw -o tb_csr +define+TB_CSR_FIRST $(CSR_SRCS)
	$(CSR_COV_DIR)/tb_csr +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,csr_cov)

TEST_TARGETS += test-csr
