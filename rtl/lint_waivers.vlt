// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

// Waivers for slang stand here too, as comment lines: "// slang -Wno-NAME : reason"

// Shared packages hold constants for every unit and build, so any one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/common/*_pkg.sv"
