// =============================================================================
// common.f : shared RAM wrappers, FIFO, slice, SECDED, CRC, adder tree, register slave
// =============================================================================
rtl/common/mi_secded_pkg.sv
rtl/common/mi_secded_enc.sv
rtl/common/mi_secded_dec.sv
rtl/common/mi_crc.sv
rtl/common/mi_ram_pkg.sv
rtl/common/mi_ram_tiles.sv
rtl/common/mi_ram_1p.sv
rtl/common/mi_ram_2p.sv
rtl/common/mi_fifo_dw.sv
rtl/common/mi_fifo_sliced.sv
rtl/common/mi_csa.sv
rtl/common/mi_skid.sv
rtl/common/mi_write_history.sv
rtl/common/mi_sweep_write.sv
rtl/common/mi_rb_slave.sv
