# ============================================================================
# eq.mk : eqcheck of synthesized and routed netlists against the RTL
# ============================================================================

EQ_BUDGET_S     ?= 7200
EQ_THREADS      ?= 3
EQ_RSS_GB       ?= 20
EQ_RESET_CYCLES ?= 4
EQ_LIBS          = $(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)

# Findings of the reference that leave an x in the golden design
EQ_X_FINDINGS := ^(x|undriven|full_case|parallel_case)[[:space:]]

empty :=
space := $(empty) $(empty)
comma := ,

# $(1) top, $(2) synthesis folder, $(3) candidate netlist, $(4) work folder.
# eqcheck refuses inputs in its working folder, so they are copied into
# in/ below it, and it runs there. With more than one clock the pulse
# guards are off, which leaves glitches and crossings to other checks. A
# reference that holds x is compared with the x as don't care.
#
# Both designs start from their resets (active low where the name ends in
# n or ni), which synthesis also assumes when it removes registers that
# are constant or equal from the reset on. The search pairs those
# registers only through the stages, and on the whole tile reading them
# took over 18 GB and did not end within an hour. Keep the memory bound
# below what the machine has free, so that the checker drops the stages
# itself and is not ended by the system.
eq_run = rm -rf $(4) && mkdir -p $(4)/in && \
         cp $(2)/reference.v $(2)/reference.v.boxes $(4)/in/ && \
         cp $(3) $(4)/in/netlist.v && cp -r $(2)/stages $(4)/in/stages && \
         clocks=$$(grep -oE 'input +(wire +)?clk_[a-z_]+' $(2)/netlist.v | awk '{print $$NF}' | sort -u | paste -sd, -) && \
         resets=$$(grep -oE 'input +(wire +)?rst_[a-z_]+' $(2)/netlist.v | awk '{print $$NF}' | sort -u \
                   | awk '{printf "%s%s: %d", (NR > 1 ? ", " : ""), $$1, ($$1 !~ /ni?$$/)}') && \
         if grep -qE '$(EQ_X_FINDINGS)' $(2)/reference.findings; then golden_x=dont_care; else golden_x=free; fi && \
         { echo "input_paths:"; \
           echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
           echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
           echo "verilog_design1_top: '$(1)'"; \
           echo "verilog_design2_top: '$(1)'"; \
           echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(EQ_LIBS)))]"; \
           echo "mode: replace"; \
           echo "golden_x: $$golden_x"; \
           echo "coarse_cells: true"; \
           if [ -n "$$clocks" ]; then echo "clock: [$$clocks]"; fi; \
           if [ $$(echo $$clocks | tr ',' '\n' | grep -c .) -gt 1 ]; then echo "control_rule: off"; fi; \
           if [ -n "$$resets" ]; then echo "reset: {$$resets}"; echo "reset_cycles: $(EQ_RESET_CYCLES)"; fi; \
           echo "hints: ['in/stages']"; \
           echo "threads: $(EQ_THREADS)"; \
           echo "budget_wall_s: $(EQ_BUDGET_S)"; \
           echo "budget_rss_gb: $(EQ_RSS_GB)"; \
           echo "report_json: report.json"; \
           echo "log_file: eqcheck.log"; \
         } > $(4)/job.yaml && \
         cd $(4) && $(EQUIV) --config job.yaml > run.txt 2>&1; \
         status=$$?; tail -5 $(4)/run.txt; echo "eqcheck exit $$status"; exit $$status
