# =============================================================================
# mi_dep_span.sby : span edit byte conservation at eight-byte beats
# =============================================================================
# Bounded proof from reset, 12 steps deep. That holds a deleting frame of up
# to ten beats with its flush beat, a deleting frame started beside the flush
# or extra beat of the frame before it, or two short inserting frames with
# stalls between them, so it covers insertion and deletion in the first,
# second or a later beat, whole beats inside a deleted span, spans that end
# at the last byte, back-to-back frames and backpressure. Each step past 12
# doubles the solver time, which is about 9 minutes at 12.

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12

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
