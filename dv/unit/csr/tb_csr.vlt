// =============================================================================
// tb_csr.vlt : lint waivers for the configuration unit testbench
// =============================================================================
`verilator_config

// Testbench arithmetic mixes int, longint and package widths on purpose
lint_off -rule WIDTHEXPAND -file "*dv/unit/csr/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/csr/*"

// The cycle loop updates testbench state in order within one edge
lint_off -rule BLKSEQ -file "*dv/unit/csr/tb_csr.sv"

// Reference functions take whole slots, and the model keeps fields that
// only the testbench reads
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csr/*"
