# ============================================================================
# unit.mk : reduction lane adder and reduction engine unit tests
# ============================================================================

RED_DIR  := $(BUILD)/unit/reduce
RED_ALU  := $(ROOT)/rtl/red/wn_red_fadd.sv \
            $(ROOT)/rtl/red/wn_red_alu.sv
RED_BASE := $(ROOT)/rtl/common/wn_pkg.sv \
            $(ROOT)/rtl/common/wn_fifo.sv \
            $(ROOT)/rtl/common/wn_rr_arb.sv \
            $(ROOT)/rtl/common/wn_matrix_arb.sv \
            $(ROOT)/rtl/common/wn_ram_1r1w.sv \
            $(addprefix $(ROOT)/,$(MODEL_FILES)) \
            $(ROOT)/rtl/router/wn_route.sv \
            $(ROOT)/rtl/router/wn_mc_route.sv \
            $(ROOT)/rtl/ni/wn_mc_split.sv \
            $(ROOT)/rtl/ni/wn_cdc_ramfifo.sv
RED_ALU_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
                $(RED_ALU) \
                $(ROOT)/dv/unit/reduce/red_ref.c \
                $(ROOT)/dv/unit/reduce/tb_red_alu.sv
RED_ENG_SRCS := $(RED_BASE) \
                $(RED_ALU) \
                $(ROOT)/rtl/red/wn_reduce_in.sv \
                $(ROOT)/rtl/red/wn_reduce_out.sv \
                $(ROOT)/rtl/red/wn_reduce_fwd.sv \
                $(ROOT)/rtl/red/wn_reduce.sv \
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
