# ============================================================================
# tools.mk : team tool commands used by the Makefile
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# The team simulator in its Verilator-compatible mode builds every testbench
SIM_VERILATE ?= poppy verilate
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

# $(1) top, $(2) constraints, $(3) netlist, $(4) defines, include paths and
# files, $(5) report folder
synth_run = gatesyn --top $(1) \
            $(addprefix --lib ,$(ASAP7_WC_LIBS) $(ASAP7_MACRO_LIBS)) \
            $(addprefix --dont-use ,$(ASAP7_DONT_USE)) \
            --sdc $(2) --threads $(JOBS) --same-polarity -o $(3) $(4) \
            > $(5)/synth.txt 2>&1
