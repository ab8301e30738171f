// =============================================================================
// tb_tmd.vlt : lint waivers for the telemetry unit testbench
// =============================================================================
`verilator_config

// Reference functions take whole slots, and loop variables are wider than
// the fields they index
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/tmd/*"
