# =============================================================================
# mi_dep_ins.sby : inserter byte conservation at eight-byte beats
# =============================================================================
# Bounded proof from reset, 16 steps deep. That holds two frames of three or
# four beats with stalls between them, so it covers insertion in the first,
# second or third beat, the extra beat, back-to-back frames and backpressure.

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 16

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang mi_dep_ins.sv mi_dep_ins_check.sv mi_dep_ins_fv.sv --top mi_dep_ins_fv
prep -top mi_dep_ins_fv
setundef -anyseq

[files]
../../../rtl/dep/mi_dep_ins.sv
mi_dep_ins_check.sv
mi_dep_ins_fv.sv
