// ============================================================================
// tb_waivers.vlt : Verilator waivers of the top-level testbench
// ============================================================================
`verilator_config

// Class members read only through the environment handle count as unused
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"

// Bus inputs start from defined values before the first clock edge
lint_off -rule PROCASSINIT -file "*dv/tb/tb_top.sv"

// The cycle loop updates testbench state in order within one edge
lint_off -rule BLKSEQ -file "*dv/tb/tb_top.sv"

// Members set by the test sequences through the environment handle
lint_off -rule UNDRIVEN -file "*dv/tb/*"

// The register map is listed whole for the tests to pick from
lint_off -rule UNUSEDPARAM -file "*dv/tb/tb_pkg.sv"
