# ============================================================================
# formal.mk : SymbiYosys proofs of the buffer, router, torus and engine
# ============================================================================

FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 7200

# Jobs as file:task of the .sby files in dv/formal. The prove tasks listed
# are the unbounded proofs that close. The inbuf_mc prove tasks are left out,
# because abc pdr did not decide them. The other jobs are bounded and check
# every property of their harness or group. The CI list holds the jobs that
# take a few processor minutes each.
FORMAL_CI_JOBS := inbuf:prove_s2_valid \
                  inbuf:prove_credit_vc \
                  inbuf:prove_credit_prompt \
                  inbuf:prove_head \
                  inbuf_mc:bmc \
                  inbuf_mc:cover \
                  router:prove_credits \
                  router:bmc \
                  net:prove_links

FORMAL_JOBS := $(FORMAL_CI_JOBS) \
               inbuf:bmc \
               router:cover \
               net:bmc \
               net:bmc_lone \
               net:cover_lone \
               net:bmc_far \
               net:bmc_harvest \
               net:cover_harvest \
               reduce:bmc \
               reduce:bmc_prompt \
               reduce:cover

FORMAL_DEPS := $(wildcard $(ROOT)/dv/formal/*.sv $(ROOT)/dv/formal/*.sby $(ROOT)/dv/formal/*.ys \
                 $(ROOT)/rtl/*/*.sv \
                 $(ROOT)/rtl/include/*.svh)

formal_name   = $(subst :,_,$(1))
formal_result = $(FORMAL_DIR)/$(call formal_name,$(1)).result

# ----------------------------------------------------------------------------
# Router model shared by the router jobs
# ----------------------------------------------------------------------------

FORMAL_MODELS     := $(FORMAL_DIR)/models
FORMAL_ROUTER_IL  := $(FORMAL_MODELS)/router.il
FORMAL_ROUTER_USE := router:bmc router:cover router:prove_credits

$(FORMAL_ROUTER_IL): $(FORMAL_DEPS)
	@mkdir -p $(FORMAL_MODELS)
	@echo "formal router model"
	@cd $(ROOT)/dv/formal && yosys -ql $(FORMAL_MODELS)/router.log \
	  -p 'script router.ys; write_rtlil $@.tmp'
	@mv $@.tmp $@

# ----------------------------------------------------------------------------
# One SymbiYosys run per job
# ----------------------------------------------------------------------------

# Only a full pass counts. A failed, undecided or timed-out run leaves its
# status word, and a run that never started leaves ERROR.
define FORMAL_RULE
$(call formal_result,$(1)): $(FORMAL_DEPS) $(if $(filter $(1),$(FORMAL_ROUTER_USE)),$(FORMAL_ROUTER_IL))
	@mkdir -p $(FORMAL_DIR)
	@echo "formal $(1)"
	@cd $(ROOT)/dv/formal && WN_FORMAL_MODELS=$(FORMAL_MODELS) timeout $(FORMAL_TIMEOUT) sby -f \
	  -d $(FORMAL_DIR)/$(call formal_name,$(1)) $(word 1,$(subst :, ,$(1))).sby \
	  $(word 2,$(subst :, ,$(1))) > $(FORMAL_DIR)/$(call formal_name,$(1)).log 2>&1; \
	  dir=$(FORMAL_DIR)/$(call formal_name,$(1)); \
	  status=$$$$(cat $$$$dir/status 2>/dev/null | cut -d' ' -f1); \
	  mode=$$$$(awk '$$$$1 == "mode" { print $$$$2 }' $$$$dir/config.sby 2>/dev/null); \
	  depth=$$$$(awk '$$$$1 == "depth" { print $$$$2 }' $$$$dir/config.sby 2>/dev/null); \
	  case "$$$$mode" in \
	    bmc) scope="bounded to depth $$$${depth:-20}" ;; \
	    cover) scope="every cover reached within depth $$$${depth:-20}" ;; \
	    *) scope="unbounded proof" ;; \
	  esac; \
	  echo "$$$${status:-ERROR} $(1) $$$$scope" > $$@
	@cat $$@
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call FORMAL_RULE,$(job))))

# $(1) target, $(2) jobs
define FORMAL_SET
.PHONY: $(1)
$(1): $(foreach job,$(2),$(call formal_result,$(job)))
	@cat $$^
	@pass=$$$$(cat $$^ | grep -c '^PASS '); \
	  echo "$(1): $$$$pass of $(words $(2)) passed"; \
	  test $$$$pass -eq $(words $(2))
endef

$(eval $(call FORMAL_SET,formal,$(FORMAL_JOBS)))
$(eval $(call FORMAL_SET,formal-ci,$(FORMAL_CI_JOBS)))

# ----------------------------------------------------------------------------
# Checkers bound into the input buffer test
# ----------------------------------------------------------------------------

FORMAL_SIM_BUILD := $(BUILD)/formal/sim_inbuf
FORMAL_CHECKERS  := $(ROOT)/dv/formal/fv_inbuf_check.sv \
                    $(ROOT)/dv/formal/fv_inbuf_mc_check.sv \
                    $(ROOT)/dv/formal/fv_inbuf_bind.sv \
                    $(ROOT)/dv/formal/fv_bind_inbuf.sv

.PHONY: formal-sim
formal-sim:
	$(SIM_VERILATE) --binary $(VFLAGS) --top-module tb_inbuf --Mdir $(FORMAL_SIM_BUILD) \
	  -o Vtb_inbuf -f $(ROOT)/rtl/sim_models.f $(INBUF_SOURCES) $(FORMAL_CHECKERS)
	$(FORMAL_SIM_BUILD)/Vtb_inbuf +verilator+rand+reset+2 +verilator+seed+1
