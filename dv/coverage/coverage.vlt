// ============================================================================
// coverage.vlt : Verilator settings of the coverage builds
// ============================================================================
`verilator_config

// Testbench code needs no line coverage, and leaving it out keeps the
// generated code of the test tasks small enough to compile. Cover properties
// are kept.
coverage_off -file "*dv/*"
