`verilator_config

// Package constants are shared by every unit; each variant uses a subset.
lint_off -rule UNUSEDPARAM -file "*/pkg/mtn_pkg.sv"

// Every reset is sampled by the disable condition of the assertion macros as
// well as used as an asynchronous reset, which is intended.
lint_off -rule SYNCASYNCNET
