# ============================================================================
# inbuf.sby : input buffer, three VCs and eight slots
# ============================================================================

# bmc checks every property to a fixed depth. Each prove task keeps one
# property and proves it unbounded. Properties without a prove task did not
# close under abc pdr and are covered by bmc alone.

[tasks]
bmc
prove_s2_valid
prove_credit_vc
prove_credit_prompt
prove_head

[options]
bmc: mode bmc
bmc: depth 12
~bmc: mode prove

[engines]
bmc: abc bmc3
~bmc: abc pdr

[script]
read_slang -D FORMAL -I . --top fv_inbuf wn_pkg.sv wn_ram_1r1w.sv wn_inbuf.sv fv_inbuf_check.sv fv_inbuf.sv
prep -top fv_inbuf
prove_s2_valid: chformal -assert -remove t:$check n:u_check.f_s2_valid %d
prove_credit_vc: chformal -assert -remove t:$check n:u_check.f_credit_vc %d
prove_credit_prompt: chformal -assert -remove t:$check n:u_check.f_credit_prompt %d
prove_head: chformal -assert -remove t:$check n:u_check.f_head %d
memory_map
opt -full

[files]
wn_typedef.svh ../../rtl/include/wn_typedef.svh
../../rtl/common/wn_pkg.sv
../../rtl/common/wn_ram_1r1w.sv
../../rtl/router/wn_inbuf.sv
fv_inbuf_check.sv
fv_inbuf.sv
