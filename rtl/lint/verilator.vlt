`verilator_config
// Assertions sample the asynchronous reset in their disable clause
lint_off -rule SYNCASYNCNET
// Package constants serve units that not every build or lint top instantiates
lint_off -rule UNUSEDPARAM -file "*/wn_pkg.sv"
