// ============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// ============================================================================

`verilator_config
