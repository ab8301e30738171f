// =============================================================================
// tb_mi_fifo_dw_fv.vlt : lint waivers for the random run of the FIFO harness
// =============================================================================
`verilator_config

// The harness starts the proof from its first-cycle flag, set at declaration
lint_off -rule PROCASSINIT -file "*dv/formal/fifo/mi_fifo_dw_fv.sv"
