# ============================================================================
# model.mk : Murphi ordering models, run outside CI
# ============================================================================

MODEL_DIR   := dv/murphi
MODEL_BUILD := $(BUILD)/model

.PHONY: model
model:
	@command -v rumur > /dev/null || { echo "FAIL model: rumur is not installed"; exit 1; }
	@bash $(MODEL_DIR)/run_models.sh $(MODEL_DIR)/models.tsv $(MODEL_BUILD)
