// =============================================================================
// tb_mi_dep_csum_eq.vlt : lint waivers for the random run of the miter
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// The miter starts its fill count at declaration, as the proof does
lint_off -rule PROCASSINIT -file "*dv/formal/csum/mi_dep_csum_eq.sv"
