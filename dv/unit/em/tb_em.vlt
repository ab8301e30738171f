// =============================================================================
// tb_em.vlt : lint waivers for the exact-match testbench
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// Reference functions take whole slots and wide loop variables
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/em/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/common/tb_match_harness.svh"
