// =============================================================================
// tb_prs.vlt : lint waivers for the parser unit testbench
// =============================================================================
`verilator_config

// Checkers and the reference take whole slots and register words and read
// only the fields they compare
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/prs/tb_prs.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/prs/mi_prs_tb_pkg.sv"
