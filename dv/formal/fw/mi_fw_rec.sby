# =============================================================================
# mi_fw_rec.sby : flow record forwarding against serial execution
# =============================================================================
# Eight records in two RAM words, records of 11 bits (signature 2, buckets 2,
# time 3). Unbounded proof by k-induction, whose base case also covers the
# first 10 cycles from reset.

[tasks]
records

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang mi_pkg.sv mi_secded_pkg.sv mi_secded_enc.sv mi_secded_dec.sv mi_ram_2p.sv mi_write_history.sv mi_sweep_write.sv mi_fw_pkg.sv mi_fw_rec.sv mi_fw_rec_fv.sv --top mi_fw_rec_fv
prep -top mi_fw_rec_fv

[files]
../../../rtl/mi_pkg.sv
../../../rtl/common/mi_secded_pkg.sv
../../../rtl/common/mi_secded_enc.sv
../../../rtl/common/mi_secded_dec.sv
../../../rtl/common/mi_ram_2p.sv
../../../rtl/common/mi_write_history.sv
../../../rtl/common/mi_sweep_write.sv
../../../rtl/fw/mi_fw_pkg.sv
../../../rtl/fw/mi_fw_rec.sv
mi_fw_rec_fv.sv
