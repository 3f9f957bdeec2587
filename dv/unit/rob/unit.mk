# ============================================================================
# unit.mk : initiator port and reorder buffer tests
# ============================================================================

ROB_BUILD   := $(BUILD)/unit/rob
ROB_RTL     := $(ROOT)/rtl/common/wn_pkg.sv \
               $(ROOT)/rtl/top/wn_build_pkg.sv \
               $(ROOT)/rtl/ni/wn_rob_pkg.sv \
               $(ROOT)/rtl/common/wn_fifo.sv \
               $(ROOT)/rtl/common/wn_rr_arb.sv \
               $(ROOT)/rtl/common/wn_ram_1r1w.sv \
               $(ROOT)/rtl/router/wn_route.sv \
               $(ROOT)/rtl/router/wn_mc_route.sv \
               $(ROOT)/rtl/ni/wn_rob_list.sv \
               $(ROOT)/rtl/ni/wn_rob_pick.sv \
               $(ROOT)/rtl/ni/wn_rob_rd.sv \
               $(ROOT)/rtl/ni/wn_rob_wr.sv \
               $(ROOT)/rtl/ni/wn_rob.sv \
               $(ROOT)/rtl/ni/wn_ni_init_decode.sv \
               $(ROOT)/rtl/ni/wn_ni_init_geom.sv \
               $(ROOT)/rtl/ni/wn_mc_split.sv \
               $(ROOT)/rtl/ni/wn_ni_init_rd.sv \
               $(ROOT)/rtl/ni/wn_ni_init_wr.sv \
               $(ROOT)/rtl/ni/wn_ni_init.sv

# Shipped builds, plus one with the word four flits wide and one whose
# multicast bands hold a single row, so a packet goes out in many copies
ROB_CONFIGS      := default 1x7 3x5 16x16 2x2 1x1 wide bands
CFG_ROB_wide     := -DWN_NUM_X=5 -DWN_NUM_Y=3 -DWN_FLIT_WIDTH=128 -DWN_AXI_DATA_WIDTH=512
CFG_ROB_bands    := -DWN_NUM_X=16 -DWN_NUM_Y=7 -DWN_FLIT_WIDTH=128 -DWN_AXI_DATA_WIDTH=128
ROB_SEED_default := 1
ROB_SEED_1x7     := 2
ROB_SEED_3x5     := 3
ROB_SEED_16x16   := 4
ROB_SEED_2x2     := 5
ROB_SEED_1x1     := 6
ROB_SEED_wide    := 7
ROB_SEED_bands   := 9

.PHONY: test-rob test-rob-acks test-rob-targ-ack
test-rob: $(addprefix test-rob-,$(ROB_CONFIGS)) test-rob-acks test-rob-targ-ack

# Write slots expecting several acks per packet, on the ROB alone
test-rob-acks:
	@mkdir -p $(ROB_BUILD)/acks
	$(call unit_verilate,rob_acks) --binary $(VFLAGS) --top-module tb_rob_acks --Mdir $(ROB_BUILD)/acks \
	  -o Vtb_rob_acks -f $(ROOT)/rtl/sim_models.f $(ROB_RTL) $(ROOT)/dv/unit/rob/tb_rob_acks.sv \
	  > $(ROB_BUILD)/acks.build.txt 2>&1 || { cat $(ROB_BUILD)/acks.build.txt; exit 1; }
	$(ROB_BUILD)/acks/Vtb_rob_acks +seed=8 +verilator+rand+reset+2 +verilator+seed+8 \
	  $(call cov_data,rob_acks)

# Status of a write ack at the target port: the worse of the request's status
# and the SRAM's B, so a request that arrives with SLVERR completes with it
ROB_TARG_RTL := $(ROOT)/rtl/common/wn_pkg.sv \
                $(ROOT)/rtl/top/wn_build_pkg.sv \
                $(ROOT)/rtl/common/wn_fifo.sv \
                $(ROOT)/rtl/common/wn_ram_1r1w.sv \
                $(ROOT)/rtl/router/wn_route.sv \
                $(ROOT)/rtl/ni/wn_ni_targ_pkg.sv \
                $(ROOT)/rtl/ni/wn_ni_targ_wdata.sv \
                $(ROOT)/rtl/ni/wn_ni_targ_rdata.sv \
                $(ROOT)/rtl/ni/wn_ni_targ.sv

test-rob-targ-ack:
	@mkdir -p $(ROB_BUILD)/targ_ack
	$(call unit_verilate,rob_targ_ack) --binary $(VFLAGS) --top-module tb_targ_ack \
	  --Mdir $(ROB_BUILD)/targ_ack -o Vtb_targ_ack -f $(ROOT)/rtl/sim_models.f $(ROB_TARG_RTL) \
	  $(ROOT)/dv/unit/rob/tb_targ_ack.sv \
	  > $(ROB_BUILD)/targ_ack.build.txt 2>&1 || { cat $(ROB_BUILD)/targ_ack.build.txt; exit 1; }
	$(ROB_BUILD)/targ_ack/Vtb_targ_ack +verilator+rand+reset+2 +verilator+seed+12 \
	  $(call cov_data,rob_targ_ack)

test-rob-%:
	@mkdir -p $(ROB_BUILD)/$*
	$(call unit_verilate,rob_$*) --binary $(VFLAGS) $(CFG_$*) $(CFG_ROB_$*) --top-module tb_rob \
	  --Mdir $(ROB_BUILD)/$* -o Vtb_rob -f $(ROOT)/rtl/sim_models.f $(ROB_RTL) \
	  $(ROOT)/dv/unit/rob/tb_rob.sv \
	  > $(ROB_BUILD)/$*.build.txt 2>&1 || { cat $(ROB_BUILD)/$*.build.txt; exit 1; }
	$(ROB_BUILD)/$*/Vtb_rob +seed=$(ROB_SEED_$*) +verilator+rand+reset+2 +verilator+seed+$(ROB_SEED_$*) \
	  $(call cov_data,rob_$*)
	$(ROB_BUILD)/$*/Vtb_rob +perf=1 +bursts=400 +seed=$(ROB_SEED_$*) $(call cov_data,rob_$*,rob_$*_perf)

TEST_TARGETS += test-rob
