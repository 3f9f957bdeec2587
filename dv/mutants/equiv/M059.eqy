# ============================================================================
# M059.eqy : extra VC in wn_outport's next-state loop
# ============================================================================

[gold]
read_slang rtl/common/wn_pkg.sv rtl/router/wn_outport.sv --top wn_outport
prep -top wn_outport

[gate]
read_slang rtl/common/wn_pkg.sv gate/rtl/router/wn_outport.sv --top wn_outport
prep -top wn_outport

[strategy sat]
use sat
depth 5
