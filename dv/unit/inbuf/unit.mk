# ============================================================================
# unit.mk : input buffer unit test
# ============================================================================

INBUF_BUILD   := $(BUILD)/unit/inbuf
INBUF_SOURCES := $(ROOT)/rtl/common/wn_pkg.sv \
                 $(ROOT)/rtl/common/wn_ram_1r1w.sv \
                 $(ROOT)/rtl/router/wn_inbuf.sv \
                 $(ROOT)/dv/unit/inbuf/tb_inbuf_env.sv \
                 $(ROOT)/dv/unit/inbuf/tb_inbuf.sv

.PHONY: test-inbuf
test-inbuf:
	$(call unit_verilate,inbuf) --binary $(VFLAGS) --top-module tb_inbuf --Mdir $(INBUF_BUILD) \
	  -o Vtb_inbuf -f $(ROOT)/rtl/sim_models.f $(INBUF_SOURCES)
	$(INBUF_BUILD)/Vtb_inbuf +verilator+rand+reset+2 +verilator+seed+1 $(call cov_data,inbuf)

TEST_TARGETS += test-inbuf
