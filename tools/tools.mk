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
