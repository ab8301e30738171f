// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Testbench files keep their per-configuration helper modules beside the top
lint_off -rule DECLFILENAME -file "*dv/*"

// Packages hold the parameters of every unit, and one build uses a subset
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
