# =============================================================================
# mi_dep_span.sby : span edit byte conservation at eight-byte beats
# =============================================================================
# Bounded proof from reset, 20 steps deep. That holds a deleting frame of up
# to eight beats with its flush beat and the start of the next frame beside
# it, or two inserting frames of three or four beats with stalls between
# them, so it covers insertion and deletion in the first, second or a later
# beat, whole beats inside a deleted span, the extra and flush beats,
# back-to-back frames and backpressure.

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang mi_dep_span.sv mi_dep_span_check.sv mi_dep_span_fv.sv --top mi_dep_span_fv
prep -top mi_dep_span_fv
setundef -anyseq

[files]
../../../rtl/dep/mi_dep_span.sv
mi_dep_span_check.sv
mi_dep_span_fv.sv
