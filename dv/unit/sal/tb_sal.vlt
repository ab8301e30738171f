// =============================================================================
// tb_sal.vlt : lint waivers for the stateful ALU testbench
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// Reference functions take whole accesses and wide loop variables
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sal/tb_sal.sv"
