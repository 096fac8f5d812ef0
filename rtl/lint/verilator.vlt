// ============================================================================
// rtl/lint/verilator.vlt : lint waivers with their reasons
// ============================================================================

`verilator_config

// The package lists whole encodings, and not every value is used by the RTL
lint_off -rule UNUSEDPARAM -file "*/sal_pkg.sv"
