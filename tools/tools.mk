# ============================================================================
# tools.mk : team tool commands used by the Makefile
# ============================================================================

# Commands of this file that CI runs
TOOL_COMMANDS := poppy gatesyn

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# The team simulator in its Verilator-compatible mode builds every testbench.
# Its model optimisation is off: with assertions on, the run goes to an engine
# that the optimisation does not speed up, and it takes most of the build. The
# throughput and 16x16 top-level builds add -O2 after it, and the last -O
# counts.
SIM_VERILATE ?= poppy verilate -O0
SIM_RUN      ?= poppy sim

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------

# $(1) top, $(2) trusted macro models, $(3) defines, include paths and files.
# Refuses latches, combinational loops, undriven and multiply driven nets.
elab_run = gatesyn lint --rules chip --no-latches --top $(1) $(addprefix --ours ,$(2)) $(3)

# ----------------------------------------------------------------------------
# Synthesis, layout and equivalence
# ----------------------------------------------------------------------------

SYNTH  ?= gatesyn
LAYOUT ?= /usr/local/bin/laypnr
EQUIV  ?= eqcheck

# $(1) top, $(2) constraints, $(3) output folder, $(4) defines, include paths
# and files. The folder receives the netlist, the reference for the
# equivalence check, the stages that guide it, the reports and synth.log.
synth_run = mkdir -p $(3) && \
            $(SYNTH) tools/synth.tcl -top $(1) -sdc $(2) -out $(3) -threads $(JOBS) \
              $(addprefix -lib ,$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)) \
              $(foreach pattern,$(ASAP7_DONT_USE),-dont_use '$(pattern)') \
              $(4) > $(3)/synth.log 2>&1 \
            || { tail -20 $(3)/synth.log; exit 1; }; \
            $(call synth_sdc_check,$(3))

# gatesyn warns with SDC-002 and goes on where it cannot run a constraint
# line, so any such warning fails the run and takes the netlist away. The
# note that it reads -reference_pin as the clock at that pin is the one
# exception: the line is run, and synthesis has ideal clocks.
synth_sdc_check = ! grep 'SDC-002' $(1)/synth.log \
                    | grep -v -e '-reference_pin is read as the clock at that pin' \
                  || { echo "synthesis skipped a constraint line"; rm -f $(1)/netlist.v; exit 1; }

# $(1) top, $(2) defines, include paths and files. A four-state run of a
# netlist with the kit's cell models, without their timing.
gate_sim_run = $(SIM_RUN) -nospecify --threads 2 --top $(1) $(2)

# Cells, area and slack of a finished synthesis run
synth_summary = grep -h -E 'FLOW-04[0-2]|PROOF-001' $(1)/synth.log | sort -u

include tools/pnr.mk
include tools/eq.mk
