`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

// The package holds constants for every unit and for software; not all are used in each build
lint_off -rule UNUSEDPARAM -file "*/mln_pkg.sv"
