# ============================================================================
# unit.mk : QoS token bucket unit test
# ============================================================================

QOS_DIR  := $(BUILD)/unit/qos
QOS_SRCS := $(ROOT)/rtl/common/wn_pkg.sv \
            $(ROOT)/rtl/ni/wn_qos.sv \
            $(ROOT)/dv/unit/qos/tb_qos.sv

.PHONY: test-qos
test-qos:
	mkdir -p $(QOS_DIR)
	$(call unit_verilate,qos) $(VFLAGS) --binary --top-module tb_qos --Mdir $(QOS_DIR) \
	  -o tb_qos $(QOS_SRCS)
	$(QOS_DIR)/tb_qos +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,qos)

TEST_TARGETS += test-qos
