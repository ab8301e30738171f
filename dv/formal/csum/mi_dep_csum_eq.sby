# =============================================================================
# mi_dep_csum_eq.sby : mutant 15 of the checksum unit is equivalent
# =============================================================================
# The mutant copy is written by mutant_copy.py from dv/mutants/mutants.tsv
# into MI_MUTANT_DIR.
# The unit has five register stages, no enable and no feedback, so its
# state after five cycles is a function of the last five inputs alone. A
# bounded check of six steps therefore covers every cycle. k-induction at
# the same depth did not finish in 15 minutes and is not used.

[tasks]
bmc

[options]
mode bmc
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang mi_pkg.sv mi_dep_pkg.sv mi_csa.sv mi_dep_csum_tree.sv mi_dep_csum.sv mi_dep_csum_mutant.sv mi_dep_csum_eq.sv --top mi_dep_csum_eq
prep -top mi_dep_csum_eq

[files]
../../../rtl/mi_pkg.sv
../../../rtl/dep/mi_dep_pkg.sv
../../../rtl/common/mi_csa.sv
../../../rtl/dep/mi_dep_csum_tree.sv
../../../rtl/dep/mi_dep_csum.sv
$MI_MUTANT_DIR/mi_dep_csum_mutant.sv
mi_dep_csum_eq.sv
