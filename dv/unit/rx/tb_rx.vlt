// =============================================================================
// tb_rx.vlt : lint waivers for the receive unit testbench
// =============================================================================
`verilator_config

// Checker processes run in program order on the clock edge on purpose
lint_off -rule BLKSEQ -file "*dv/unit/rx/tb_rx.sv"

// Report and name helpers take whole slots and enum values
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rx/tb_rx.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rx/mi_rx_ref_pkg.sv"
