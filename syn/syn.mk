# ============================================================================
# syn.mk : synthesis, layout and equivalence targets
# ============================================================================

include syn/asap7.mk

SYN_DIR := $(BUILD)/syn
PNR_DIR := $(BUILD)/pnr
EQ_DIR  := $(BUILD)/eq

TILE_TOP     := wn_tile_top
TILE_SDC     := syn/wn_tile.sdc
TILE_FILES   := $(call flist,rtl/wn_tile.f)
TILE_SOURCES := $(INCLUDES) $(TILE_FILES)

# Units that are synthesized alone, with the tile constraints
ROUTER_UNITS := wn_inbuf wn_outport wn_vcalloc wn_swalloc wn_xbar wn_route wn_link
NI_UNITS     := wn_csr wn_qos
UNITS        := $(ROUTER_UNITS) wn_router $(NI_UNITS)

.PHONY: unit-missing
unit-missing:
	@echo "name the design unit, as in UNIT=wn_router"
	@exit 1

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

.PHONY: synth synth-unit synth-units

# The netlist is flat, so a cell without a name is counted in the unit that
# most of its loads belong to.
synth: synth-unit-$(TILE_TOP)
	@python3 syn/breakdown.py $(SYN_DIR)/$(TILE_TOP)/netlist.v $(SYN_DIR)/$(TILE_TOP)/cells.txt \
	  | tee $(SYN_DIR)/$(TILE_TOP)/breakdown.txt

synth-unit: $(if $(UNIT),synth-unit-$(UNIT),unit-missing)

synth-units: $(addprefix synth-unit-,$(UNITS))

.PRECIOUS: $(SYN_DIR)/%/netlist.v

synth-unit-%: $(SYN_DIR)/%/netlist.v
	@echo "== $*"
	@$(call synth_summary,$(SYN_DIR)/$*)

$(SYN_DIR)/%/netlist.v: $(TILE_FILES) $(wildcard rtl/include/*) $(TILE_SDC) tools/synth.tcl
	$(call synth_run,$*,$(TILE_SDC),$(SYN_DIR)/$*,$(TILE_SOURCES))

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# The tile is laid out whole. Its units can still be laid out alone with
# PNR_UNITS or pnr-unit, from the same configuration and constraints.
PNR_UNITS ?= $(TILE_TOP)

.PHONY: pnr pnr-unit

pnr: $(addprefix pnr-unit-,$(PNR_UNITS))

pnr-unit: $(if $(UNIT),pnr-unit-$(UNIT),unit-missing)

# The synthesis results are copied first, so that the routed netlist is
# checked against the RTL it came from even after a later synthesis.
pnr-unit-%: $(SYN_DIR)/%/netlist.v $(wildcard syn/*.mk syn/*.tcl)
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*/synth
	cp -r $(SYN_DIR)/$*/netlist.v $(SYN_DIR)/$*/reference.* $(SYN_DIR)/$*/stages $(PNR_DIR)/$*/synth/
	$(call pnr_run,$*,$(PNR_DIR)/$*/synth/netlist.v,$(PNR_DIR)/$*)
	@echo "== $*"
	@$(call pnr_check,$*,,$(PNR_DIR)/$*)

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------

# Every laid-out design as routed against its RTL. A synthesized netlist is
# checked alone with eq-unit.
EQ_UNITS ?= $(PNR_UNITS)

.PHONY: eq eq-unit eq-routed

eq: eq-routed

eq-routed: $(addprefix eq-routed-,$(EQ_UNITS))

eq-unit: $(if $(UNIT),eq-unit-$(UNIT),unit-missing)

eq-unit-%: $(SYN_DIR)/%/netlist.v
	@$(call eq_run,$*,$(SYN_DIR)/$*,$<,$(EQ_DIR)/$*/synth)

eq-routed-%:
	@$(call eq_run,$*,$(PNR_DIR)/$*/synth,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(EQ_DIR)/$*/routed)
