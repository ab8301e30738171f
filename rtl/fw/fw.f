// =============================================================================
// fw.f : flow watch unit
// =============================================================================
rtl/fw/mi_fw_pkg.sv
rtl/fw/mi_fw_regs.sv
rtl/fw/mi_fw_hash.sv
rtl/fw/mi_fw_hyst.sv
rtl/fw/mi_fw_rec.sv
rtl/fw/mi_fw.sv
