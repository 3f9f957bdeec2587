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
# MUTANT_IDS='M066 M067' runs only the rows named.
.PHONY: mutants mutants-waived mutants-draw
mutants:
	python3 $(MUTANT_DIR)/run.py --root $(ROOT) --work $(MUTANT_BUILD) \
	  --jobs $(MUTANT_JOBS) --first "$(MUTANT_FIRST)" $(if $(MUTANT_IDS),--ids "$(MUTANT_IDS)")

mutants-waived:
	python3 $(MUTANT_DIR)/run.py --root $(ROOT) --work $(MUTANT_BUILD) \
	  --jobs $(MUTANT_JOBS) --first "$(MUTANT_FIRST)" --waived only

# CHANGED=<commit> draws only lines added or changed since that commit, and
# LINES=<file> only the path:line entries of the file
mutants-draw:
	@test -n "$(UNITS)" -a -n "$(N)" || { echo "usage: make mutants-draw UNITS='wn_rob ...' N=count [CHANGED=commit] [LINES=file]"; exit 1; }
	python3 $(MUTANT_DIR)/draw.py --root $(ROOT) --units "$(UNITS)" --count $(N) \
	  $(if $(CHANGED),--changed $(CHANGED)) $(if $(LINES),--lines $(LINES))
