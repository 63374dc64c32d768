`verilator_config

// Package constants are shared by every unit; each variant uses a subset.
lint_off -rule UNUSEDPARAM -file "*/pkg/mtn_pkg.sv"
