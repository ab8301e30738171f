# =============================================================================
# mi_fw_hyst.sby : hysteresis entries against serial execution
# =============================================================================
# All 64 entries at full width, one tracked queue. Unbounded proof by
# k-induction. The unit's own assertions use implications, so it is read
# apart from the harness with its assertions left out. They run in the
# Verilator builds.

[tasks]
entries

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions mi_pkg.sv mi_fw_pkg.sv mi_fw_hyst.sv mi_fw_hyst_probe.sv --top mi_fw_hyst_probe
read_slang --extern-modules mi_pkg.sv mi_fw_pkg.sv mi_fw_hyst_fv.sv --top mi_fw_hyst_fv
prep -top mi_fw_hyst_fv

[files]
../../../rtl/mi_pkg.sv
../../../rtl/fw/mi_fw_pkg.sv
../../../rtl/fw/mi_fw_hyst.sv
mi_fw_hyst_probe.sv
mi_fw_hyst_fv.sv
