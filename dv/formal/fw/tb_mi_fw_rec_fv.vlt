// =============================================================================
// tb_mi_fw_rec_fv.vlt : lint waivers for the random run of the record harness
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/fw/mi_fw_pkg.sv"

// The harness starts the proof from its first-cycle flag, set at declaration
lint_off -rule PROCASSINIT -file "*dv/formal/fw/mi_fw_rec_fv.sv"

// Only the error flags of the event are checked, the address and syndrome
// are the ECC test's concern
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/fw/mi_fw_rec_fv.sv" -match "*'ecc'*"
