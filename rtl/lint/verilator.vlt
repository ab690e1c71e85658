// =============================================================================
// lint/verilator.vlt : Verilator lint waivers
// =============================================================================
`verilator_config

// Package constants are shared by all units, and no unit uses every one
lint_off -rule UNUSEDPARAM -file "*tk_pkg.sv"

// Assertions sample the reset in their disable condition, which is not a flop
lint_off -rule SYNCASYNCNET
