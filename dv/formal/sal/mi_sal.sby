# =============================================================================
# mi_sal.sby : stateful ALU forwarding against serial execution
# =============================================================================
# Four registers of two 4-bit halves. The short task reads two cycles before
# execution, the stage task six, as the stage does. Both are unbounded proofs
# by k-induction, whose base case also covers the first 12 or 20 cycles.

[tasks]
short
stage

[options]
mode prove
short: depth 12
stage: depth 20

[engines]
smtbmc bitwuzla

[script]
short: read_slang -G RD_TO_EX=2 mi_pkg.sv mi_secded_pkg.sv mi_secded_enc.sv mi_secded_dec.sv mi_ram_2p.sv mi_write_history.sv mi_sweep_write.sv mi_sal.sv mi_sal_fv.sv --top mi_sal_fv
stage: read_slang -G RD_TO_EX=6 mi_pkg.sv mi_secded_pkg.sv mi_secded_enc.sv mi_secded_dec.sv mi_ram_2p.sv mi_write_history.sv mi_sweep_write.sv mi_sal.sv mi_sal_fv.sv --top mi_sal_fv
prep -top mi_sal_fv

[files]
../../../rtl/mi_pkg.sv
../../../rtl/common/mi_secded_pkg.sv
../../../rtl/common/mi_secded_enc.sv
../../../rtl/common/mi_secded_dec.sv
../../../rtl/common/mi_ram_2p.sv
../../../rtl/common/mi_write_history.sv
../../../rtl/common/mi_sweep_write.sv
../../../rtl/stage/mi_sal.sv
mi_sal_fv.sv
