// =============================================================================
// rx.f : receive unit
// =============================================================================
rtl/rx/mi_rx_regs.sv
rtl/rx/mi_rx_frame.sv
rtl/rx/mi_rx.sv
