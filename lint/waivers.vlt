// =============================================================================
// waivers.vlt : Verilator lint waivers with their reasons
// =============================================================================

`verilator_config

// Shared package
// The package holds the constants of every unit, and no build reads them all.
lint_off -rule UNUSEDPARAM -file "*/sbk_pkg.sv"
