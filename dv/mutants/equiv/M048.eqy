# ============================================================================
# M048.eqy : widened response header slice in wn_cdc_ini_guard
# ============================================================================

[gold]
read_slang rtl/common/wn_pkg.sv rtl/ni/wn_cdc_ini_guard.sv --top wn_cdc_ini_guard
prep -top wn_cdc_ini_guard

[gate]
read_slang rtl/common/wn_pkg.sv gate/rtl/ni/wn_cdc_ini_guard.sv --top wn_cdc_ini_guard
prep -top wn_cdc_ini_guard

[strategy sat]
use sat
depth 5
