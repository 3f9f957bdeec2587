# ============================================================================
# mutants.mk : mutant table draw and run
# ============================================================================

MUTANT_DIR   := dv/mutants
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_JOBS  ?= 2

# Rows of these tests take longest and start first
MUTANT_FIRST := test-router test-mctree test-rob

# The make of each copy shares this make's job slots (make -j N mutants).
# Waived survivors are listed but not run, and mutants-waived runs them.
.PHONY: mutants mutants-waived mutants-draw
mutants:
	python3 $(MUTANT_DIR)/run.py --root $(ROOT) --work $(MUTANT_BUILD) \
	  --jobs $(MUTANT_JOBS) --first "$(MUTANT_FIRST)"

mutants-waived:
	python3 $(MUTANT_DIR)/run.py --root $(ROOT) --work $(MUTANT_BUILD) \
	  --jobs $(MUTANT_JOBS) --first "$(MUTANT_FIRST)" --waived only

mutants-draw:
	@test -n "$(UNITS)" -a -n "$(N)" || { echo "usage: make mutants-draw UNITS='wn_rob ...' N=count"; exit 1; }
	python3 $(MUTANT_DIR)/draw.py --root $(ROOT) --units "$(UNITS)" --count $(N)
