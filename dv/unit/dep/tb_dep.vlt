// =============================================================================
// tb_dep.vlt : lint waivers for the deparser unit testbench
// =============================================================================
`verilator_config

// The package serves every unit, and this build holds one of them
lint_off -rule UNUSEDPARAM -file "*rtl/mi_pkg.sv"

// Delay line and result FIFO fill levels are read only where a phase needs them
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dep/tb_dep.sv"

// Frame helpers take whole records, and class fields are set by the testbench
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dep/mi_dep_tb_pkg.sv"
lint_off -rule UNDRIVEN -file "*dv/unit/dep/mi_dep_tb_pkg.sv"

// Monitors keep their own running state with blocking updates
lint_off -rule BLKSEQ -file "*dv/unit/dep/tb_dep.sv"

// Frame queues are filled by one driver and emptied by the next
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/dep/tb_dep.sv"
