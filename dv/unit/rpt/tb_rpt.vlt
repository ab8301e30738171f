// =============================================================================
// tb_rpt.vlt : lint waivers for the report generator testbench
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// The reference takes whole requests
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rpt/*.sv"
