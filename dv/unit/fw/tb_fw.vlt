// =============================================================================
// tb_fw.vlt : lint waivers for the flow watch testbench
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// Reference functions take whole frames and slots
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fw/*.sv"
