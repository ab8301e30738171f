// =============================================================================
// tb_span.vlt : lint waivers for the span edit testbench
// =============================================================================
`verilator_config

// The followed-byte state of the properties is there for the formal harness
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dep/tb_span.sv"

// Monitors keep their own running state with blocking updates
lint_off -rule BLKSEQ -file "*dv/unit/dep/tb_span.sv"

// Frame queues are filled by the phases and emptied by the driver and monitor
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/dep/tb_span.sv"
