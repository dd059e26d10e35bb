// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package carries constants for every unit, so each unit leaves most unused
lint_off -rule UNUSEDPARAM -file "*rtl/etn_pkg.sv"

// Interfaces carry every field of a link, and a modport user reads only its own
lint_off -rule UNUSEDSIGNAL -file "*rtl/etn_*_if.sv"
