// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Testbench files keep their per-configuration helper modules beside the top
lint_off -rule DECLFILENAME -file "*dv/*"

// Packages hold the parameters of every unit, and one build uses a subset
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Registers of one word leave the word outputs of mi_rb_slave open
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'o_word'"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*empty reference: 'o_write_word'"
