# ============================================================================
# unit.mk : reduction lane adder and reduction engine unit tests
# ============================================================================

# RED_RTL names the folder of the reduction RTL, so that the tests can be run
# against a copy of it elsewhere
RED_DIR  := $(BUILD)/unit/reduce
RED_RTL  ?= $(ROOT)/rtl/red
RED_BASE := $(ROOT)/rtl/common/wn_pkg.sv \
            $(ROOT)/rtl/common/wn_fifo.sv \
            $(ROOT)/rtl/common/wn_rr_arb.sv \
            $(ROOT)/rtl/common/wn_matrix_arb.sv \
            $(ROOT)/rtl/common/wn_ram_1r1w.sv \
            $(addprefix $(ROOT)/,$(MODEL_FILES)) \
            $(ROOT)/rtl/router/wn_route.sv \
            $(ROOT)/rtl/router/wn_mc_route.sv \
            $(ROOT)/rtl/ni/wn_mc_split.sv
RED_ALU_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
                $(wildcard $(RED_RTL)/wn_red_alu.sv $(RED_RTL)/wn_red_fadd*.sv) \
                $(ROOT)/dv/unit/reduce/red_ref.c \
                $(ROOT)/dv/unit/reduce/tb_red_alu.sv
RED_ENG_SRCS := $(RED_BASE) \
                $(wildcard $(RED_RTL)/wn_red*.sv) \
                $(ROOT)/dv/unit/reduce/red_ref.c \
                $(ROOT)/dv/unit/reduce/tb_reduce.sv

.PHONY: test-red-alu test-reduce
test-red-alu:
	mkdir -p $(RED_DIR)/alu
	$(call unit_verilate,red_alu) $(VFLAGS) --binary --top-module tb_red_alu \
	  --Mdir $(RED_DIR)/alu -o tb_red_alu $(RED_ALU_SRCS)
	$(RED_DIR)/alu/tb_red_alu +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,red_alu)

test-reduce:
	mkdir -p $(RED_DIR)/engine
	$(call unit_verilate,reduce) $(VFLAGS) --binary --top-module tb_reduce \
	  --Mdir $(RED_DIR)/engine -o tb_reduce $(RED_ENG_SRCS)
	$(RED_DIR)/engine/tb_reduce +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,reduce)

TEST_TARGETS += test-red-alu test-reduce
