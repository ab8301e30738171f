# =============================================================================
# mi_credit.sby : delay line and header-result FIFO never overflow
# =============================================================================
# mi_rx and the three FIFOs of mi_top, not mi_top itself. The header path is
# abstracted as a 40-cycle delay line of frame flags. Reduced configuration
# (delay line 64 beats, header-result FIFO 64, side FIFO 16). Unbounded proof
# by k-induction, whose base case also covers the first 10 cycles from
# reset. The FIFOs' own assertions are proved with it. mi_rx is read apart
# from the harness with its assertions left out, because they use
# implications. They run in the Verilator builds.

[tasks]
reduced

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D MI_REDUCED --ignore-assertions mi_pkg.sv mi_rb_slave.sv mi_rx_regs.sv mi_rx_frame.sv mi_rx.sv mi_rx_probe.sv --top mi_rx_probe
read_slang -D MI_REDUCED --extern-modules mi_pkg.sv mi_ram_1p.sv mi_fifo_dw.sv mi_credit_fv.sv --top mi_credit_fv
prep -top mi_credit_fv

[files]
../../../rtl/mi_pkg.sv
../../../rtl/common/mi_rb_slave.sv
../../../rtl/common/mi_ram_1p.sv
../../../rtl/common/mi_fifo_dw.sv
../../../rtl/rx/mi_rx_regs.sv
../../../rtl/rx/mi_rx_frame.sv
../../../rtl/rx/mi_rx.sv
mi_rx_probe.sv
mi_credit_fv.sv
