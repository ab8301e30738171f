# =============================================================================
# mi_fifo_dw.sby : double-width FIFO order and RAM port
# =============================================================================

[tasks]
depth8
depth10

[options]
mode prove

[engines]
abc pdr

[script]
depth8: read_slang -G DEPTH=8 mi_fifo_dw.sv mi_ram_1p.sv mi_fifo_dw_fv.sv --top mi_fifo_dw_fv
depth10: read_slang -G DEPTH=10 mi_fifo_dw.sv mi_ram_1p.sv mi_fifo_dw_fv.sv --top mi_fifo_dw_fv
prep -top mi_fifo_dw_fv

[files]
../../../rtl/common/mi_fifo_dw.sv
../../../rtl/common/mi_ram_1p.sv
mi_fifo_dw_fv.sv
