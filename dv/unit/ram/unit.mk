# ============================================================================
# unit.mk : RAM wrapper unit test
# ============================================================================

RAM_BUILD   := $(BUILD)/unit/ram
RAM_SOURCES := $(ROOT)/rtl/common/wn_ram_1r1w.sv \
               $(ROOT)/dv/unit/ram/tb_ram_port.sv \
               $(ROOT)/dv/unit/ram/tb_ram.sv

.PHONY: test-ram
test-ram:
	$(call unit_verilate,ram) --binary $(VFLAGS) --top-module tb_ram --Mdir $(RAM_BUILD) -o Vtb_ram \
	  -f $(ROOT)/rtl/sim_models.f $(RAM_SOURCES)
	$(RAM_BUILD)/Vtb_ram +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,ram)

TEST_TARGETS += test-ram
