# ============================================================================
# unit.mk : clock crossing and target port unit tests
# ============================================================================

CDC_BUILD   := $(BUILD)/unit/cdc
CDC_SOURCES := $(ROOT)/rtl/common/wn_pkg.sv \
               $(ROOT)/rtl/common/wn_sync.sv \
               $(ROOT)/rtl/common/wn_ram_1r1w.sv \
               $(ROOT)/rtl/router/wn_outport.sv \
               $(ROOT)/rtl/ni/wn_qos.sv \
               $(ROOT)/rtl/ni/wn_cdc_async_fifo.sv \
               $(ROOT)/rtl/ni/wn_cdc_ramfifo.sv \
               $(ROOT)/rtl/ni/wn_cdc_pack.sv \
               $(ROOT)/rtl/ni/wn_cdc_unpack.sv \
               $(ROOT)/rtl/ni/wn_cdc_tile_inj.sv \
               $(ROOT)/rtl/ni/wn_cdc_tile_ej.sv \
               $(ROOT)/rtl/ni/wn_cdc_inj_queue.sv \
               $(ROOT)/rtl/ni/wn_cdc_inj.sv \
               $(ROOT)/rtl/ni/wn_cdc_ej.sv \
               $(ROOT)/rtl/router/wn_route.sv \
               $(ROOT)/rtl/ni/wn_cdc_ini_guard.sv \
               $(ROOT)/rtl/ni/wn_cdc_targ_guard.sv \
               $(ROOT)/rtl/ni/wn_cdc_red.sv \
               $(ROOT)/rtl/ni/wn_cdc_red_cross.sv \
               $(ROOT)/rtl/ni/wn_cdc.sv \
               $(ROOT)/dv/unit/cdc/tb_cdc.sv

.PHONY: test-cdc
test-cdc:
	$(call unit_verilate,cdc) --binary $(VFLAGS) --top-module tb_cdc --Mdir $(CDC_BUILD) \
	  -o Vtb_cdc -f $(ROOT)/rtl/sim_models.f $(CDC_SOURCES)
	$(CDC_BUILD)/Vtb_cdc +verilator+rand+reset+2 +verilator+seed+7 $(call cov_data,cdc)

TEST_TARGETS += test-cdc

CDC_RESET_BUILD := $(BUILD)/unit/cdc_reset

.PHONY: test-cdc-reset
test-cdc-reset:
	$(call unit_verilate,cdc_reset) --binary $(VFLAGS) --top-module tb_cdc_reset --Mdir $(CDC_RESET_BUILD) \
	  -o Vtb_cdc_reset -f $(ROOT)/rtl/sim_models.f $(filter-out %/tb_cdc.sv,$(CDC_SOURCES)) \
	  $(ROOT)/dv/unit/cdc/tb_cdc_reset.sv
	$(CDC_RESET_BUILD)/Vtb_cdc_reset +verilator+rand+reset+2 +verilator+seed+11 \
	  $(call cov_data,cdc_reset)

TEST_TARGETS += test-cdc-reset

# A tile reset that cuts a response queued behind complete ones, with the
# response credits held
.PHONY: test-cdc-reset-cut
test-cdc-reset-cut: test-cdc-reset
	$(CDC_RESET_BUILD)/Vtb_cdc_reset +verilator+rand+reset+2 +verilator+seed+11 +cut_stalled \
	  $(call cov_data,cdc_reset,cdc_reset_cut)

TEST_TARGETS += test-cdc-reset-cut

TARG_BUILD   := $(BUILD)/unit/targ
TARG_SOURCES := $(ROOT)/rtl/common/wn_pkg.sv \
                $(ROOT)/rtl/common/wn_fifo.sv \
                $(ROOT)/rtl/common/wn_ram_1r1w.sv \
                $(ROOT)/rtl/router/wn_route.sv \
                $(ROOT)/rtl/ni/wn_ni_targ_pkg.sv \
                $(ROOT)/rtl/ni/wn_ni_targ_wdata.sv \
                $(ROOT)/rtl/ni/wn_ni_targ_rdata.sv \
                $(ROOT)/rtl/ni/wn_ni_targ.sv \
                $(ROOT)/dv/unit/cdc/tb_ni_targ.sv

.PHONY: test-targ
test-targ:
	$(call unit_verilate,targ) --binary $(VFLAGS) --top-module tb_ni_targ --Mdir $(TARG_BUILD) \
	  -o Vtb_ni_targ -f $(ROOT)/rtl/sim_models.f $(TARG_SOURCES)
	$(TARG_BUILD)/Vtb_ni_targ +verilator+rand+reset+2 +verilator+seed+3 $(call cov_data,targ)

TEST_TARGETS += test-targ

TARG_NETRST_BUILD := $(BUILD)/unit/targ_netrst

# Once per clock mode, because a write may start its W beats early with one clock
.PHONY: test-targ-netrst
test-targ-netrst:
	for sync in 0 1; do \
	  $(call unit_verilate,targ_netrst) --binary $(VFLAGS) --top-module tb_ni_targ_netrst -GTileSync=$$sync \
	    --Mdir $(TARG_NETRST_BUILD)/sync$$sync -o Vtb_ni_targ_netrst -f $(ROOT)/rtl/sim_models.f \
	    $(filter-out %/tb_ni_targ.sv,$(TARG_SOURCES)) $(ROOT)/dv/unit/cdc/tb_ni_targ_netrst.sv && \
	  $(TARG_NETRST_BUILD)/sync$$sync/Vtb_ni_targ_netrst +verilator+rand+reset+2 \
	    +verilator+seed+5 $(call cov_data,targ_netrst,targ_netrst_sync$$sync) || exit 1; \
	done

TEST_TARGETS += test-targ-netrst

# Reduction half of the crossing: results that cannot be written, and the
# counts and faults across a tile reset
CDC_RED_BUILD := $(BUILD)/unit/cdc_red

.PHONY: test-cdc-red
test-cdc-red:
	mkdir -p $(CDC_RED_BUILD)/red $(CDC_RED_BUILD)/cross
	$(call unit_verilate,cdc_red) --binary $(VFLAGS) --top-module tb_cdc_red --Mdir $(CDC_RED_BUILD)/red \
	  -o Vtb_cdc_red -f $(ROOT)/rtl/sim_models.f $(ROOT)/rtl/common/wn_pkg.sv \
	  $(ROOT)/rtl/ni/wn_cdc_red.sv $(ROOT)/dv/unit/cdc/tb_cdc_red.sv
	$(CDC_RED_BUILD)/red/Vtb_cdc_red +verilator+rand+reset+2 +verilator+seed+13 \
	  $(call cov_data,cdc_red)
	$(call unit_verilate,cdc_red_cross) --binary $(VFLAGS) --top-module tb_cdc_red_cross \
	  --Mdir $(CDC_RED_BUILD)/cross -o Vtb_cdc_red_cross -f $(ROOT)/rtl/sim_models.f \
	  $(ROOT)/rtl/common/wn_pkg.sv $(ROOT)/rtl/common/wn_sync.sv \
	  $(ROOT)/rtl/ni/wn_cdc_red_cross.sv $(ROOT)/dv/unit/cdc/tb_cdc_red_cross.sv
	$(CDC_RED_BUILD)/cross/Vtb_cdc_red_cross +verilator+rand+reset+2 +verilator+seed+17 \
	  $(call cov_data,cdc_red_cross)

TEST_TARGETS += test-cdc-red
