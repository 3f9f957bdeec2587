# ============================================================================
# gate.mk : tests of the routed tile netlist
# ============================================================================

GATE_DIR     := $(BUILD)/gate
GATE_TILE    ?= 36
GATE_SEEDS   ?= 1 2 3
GATE_TEST    ?= gate_tile
GATE_NETLIST ?= $(PNR_DIR)/$(TILE_TOP)/results/asap7/$(TILE_TOP)/base/6_final.v
GATE_CELLS   := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_MODELS  := $(call flist,rtl/sim_models.f)

# The array's RTL without the single-tile top, whose name the netlist takes
GATE_RTL     := $(filter-out rtl/top/wn_tile_top.sv,$(call flist,rtl/wn_noc.f))

.PHONY: gate gate-reset gate-top gate-build

gate: gate-reset gate-top

# ----------------------------------------------------------------------------
# Reset from unknown values
# ----------------------------------------------------------------------------

# Four-state run of the tile alone. Every register starts unknown, and every
# valid and ready output must be known from the fourth cycle of reset on.
gate-reset: $(GATE_NETLIST)
	@rm -rf $(GATE_DIR)/reset && mkdir -p $(GATE_DIR)/reset
	@$(call gate_sim_run,tb_gate_reset,$(INCLUDES) rtl/common/wn_pkg.sv rtl/top/wn_build_pkg.sv \
	  $(GATE_CELLS) $(GATE_MODELS) $(GATE_NETLIST) dv/gate/tb_gate_reset.sv) \
	  > $(GATE_DIR)/reset/run.txt 2>&1; status=$$?; \
	  grep -E '^(ERROR|tb_gate_reset|PASS)' $(GATE_DIR)/reset/run.txt; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(GATE_DIR)/reset/run.txt

# ----------------------------------------------------------------------------
# Default array with one netlist tile
# ----------------------------------------------------------------------------

# The 8x8 build with tile GATE_TILE replaced by the netlist, beside an RTL copy
# that it is compared with. The harness is two-state, so each seed starts
# from its own random register values.
$(GATE_DIR)/top/Vtb_noc: $(GATE_NETLIST) $(TOP_DEPS) dv/gate/tb_gate_noc.sv
	@mkdir -p $(@D)
	@echo "build  gate-level top, tile $(GATE_TILE)"
	@$(SIM_VERILATE) $(TOP_VFLAGS) -j 2 $(TOP_DEFINES_8x8) +define+TB_GATE_TILE=$(GATE_TILE) \
	  --Mdir $(@D) -o Vtb_noc $(INCLUDES) $(GATE_MODELS) $(GATE_RTL) $(GATE_CELLS) $(GATE_NETLIST) dv/gate/tb_gate_noc.sv \
	  $(TOP_SV) $(TOP_CPP) > $(@D)/build.txt 2>&1 || { tail -n 40 $(@D)/build.txt; exit 1; }

gate-build: $(GATE_DIR)/top/Vtb_noc

gate-top: $(GATE_DIR)/top/Vtb_noc
	@failed=0; \
	for seed in $(GATE_SEEDS); do \
	  $< +test=$(ROOT)/dv/tests/cases/$(GATE_TEST).test +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $(GATE_DIR)/top/seed$$seed.txt 2>&1; status=$$?; \
	  grep -m 3 -E '^(ERROR|%Error)' $(GATE_DIR)/top/seed$$seed.txt; \
	  printf "  %-12s seed %-4s %s\n" $(GATE_TEST) $$seed $$([ $$status -eq 0 ] && echo PASS || echo FAIL); \
	  [ $$status -eq 0 ] || failed=1; \
	done; exit $$failed
