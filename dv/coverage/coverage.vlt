`verilator_config
// Only the RTL is measured, so the testbenches are built without counters
coverage_off -file "*/dv/*"
