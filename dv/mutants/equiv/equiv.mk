# ============================================================================
# equiv.mk : equivalence proofs of surviving mutants
# ============================================================================

EQUIV_DIR   := dv/mutants/equiv
EQUIV_BUILD := $(BUILD)/mutants/equiv

# Rows proved on a miter of the original and the mutant
EQUIV_SBY := M004 M009 M021 M022 M030 M041 M048 M050 M054 M055 M058 M059 M075 M077 M081 M084 M090 \
             M094 M095

EQUIV_TARGETS := $(addprefix mutants-equiv-,$(EQUIV_SBY))

.PHONY: mutants-equiv $(EQUIV_TARGETS)
mutants-equiv: $(EQUIV_TARGETS)

# Each proof runs in a folder of its own, holding the mutated file and links
# to the RTL and to this folder
equiv_setup = rm -rf $(EQUIV_BUILD)/$(1) && mkdir -p $(EQUIV_BUILD)/$(1) && \
              python3 $(EQUIV_DIR)/apply.py --root $(ROOT) $(1) $(EQUIV_BUILD)/$(1)/gate && \
              ln -s $(ROOT)/rtl $(EQUIV_BUILD)/$(1)/rtl && \
              ln -s $(ROOT)/$(EQUIV_DIR) $(EQUIV_BUILD)/$(1)/equiv

# Anything but a proof fails, an undecided one included
$(addprefix mutants-equiv-,$(EQUIV_SBY)): mutants-equiv-%:
	$(call equiv_setup,$*)
	cp $(EQUIV_DIR)/$*.sby $(EQUIV_BUILD)/$*/
	cd $(EQUIV_BUILD)/$* && sby -f $*.sby > sby.txt 2>&1 || { tail -20 sby.txt; exit 1; }
	grep -q 'DONE (PASS, rc=0)' $(EQUIV_BUILD)/$*/sby.txt
	@echo "$*: proved equivalent"

