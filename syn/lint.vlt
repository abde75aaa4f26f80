`verilator_config
// The assertion macros use the asynchronous reset in disable iff
lint_off -rule SYNCASYNCNET
// Package constants are shared by units that each use a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cz_pkg.sv"
