`verilator_config
// Assertions sample the asynchronous reset in their disable clause
lint_off -rule SYNCASYNCNET
