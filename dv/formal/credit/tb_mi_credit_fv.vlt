// =============================================================================
// tb_mi_credit_fv.vlt : lint waivers for the random run of the credit harness
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// The harness starts the proof from its first-cycle flag, set at declaration
lint_off -rule PROCASSINIT -file "*dv/formal/credit/mi_credit_fv.sv"
