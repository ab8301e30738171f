# =============================================================================
# mi_credit.sby : delay line and header-result FIFO never overflow
# =============================================================================

[tasks]
short
path

[options]
mode prove

[engines]
abc pdr

[script]
short: read_slang -D MI_REDUCED --ignore-assertions -G HP_LEN=4 -G SIDE_AT=2 mi_pkg.sv mi_rb_slave.sv mi_ram_1p.sv mi_fifo_dw.sv mi_rx_regs.sv mi_rx_frame.sv mi_rx.sv mi_credit_loop.sv --top mi_credit_loop
short: read_slang -D MI_REDUCED --extern-modules mi_pkg.sv mi_credit_fv.sv --top mi_credit_fv
path: read_slang -D MI_REDUCED --ignore-assertions mi_pkg.sv mi_rb_slave.sv mi_ram_1p.sv mi_fifo_dw.sv mi_rx_regs.sv mi_rx_frame.sv mi_rx.sv mi_credit_loop.sv --top mi_credit_loop
path: read_slang -D MI_REDUCED --extern-modules mi_pkg.sv mi_credit_fv.sv --top mi_credit_fv
prep -top mi_credit_fv

[files]
../../../rtl/mi_pkg.sv
../../../rtl/common/mi_rb_slave.sv
../../../rtl/common/mi_ram_1p.sv
../../../rtl/common/mi_fifo_dw.sv
../../../rtl/rx/mi_rx_regs.sv
../../../rtl/rx/mi_rx_frame.sv
../../../rtl/rx/mi_rx.sv
mi_credit_loop.sv
mi_credit_fv.sv
