# ============================================================================
# asap7.mk : ASAP7 libraries for synthesis and layout
# ============================================================================

FLOW_HOME     ?= /opt/orfs/flow
ASAP7_DIR     := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Slow corner, regular threshold; the macros come last because the first
# library sets the time unit (the cells are in picoseconds, the macros in ns).
ASAP7_WC_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

ASAP7_MACROS  := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
ASAP7_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_MACRO_LEFS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Cells that the flow keeps out of synthesis
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
