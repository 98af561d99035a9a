// ============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config

// Package constants also serve the register header and the testbench, so the
// RTL does not read every one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
