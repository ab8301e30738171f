// =============================================================================
// tb_mi_sal_fv.vlt : lint waivers for the random run of the proof harness
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// The harness starts the proof from its first-cycle flag, set at declaration
lint_off -rule PROCASSINIT -file "*dv/formal/sal/mi_sal_fv.sv"

// Operand fields of the instruction are the stage's concern, not the unit's
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/sal/*"
