// =============================================================================
// rpt.f : report generator
// =============================================================================
rtl/rpt/mi_rpt_pkg.sv
rtl/rpt/mi_rpt_regs.sv
rtl/rpt/mi_rpt_bucket.sv
rtl/rpt/mi_rpt_build.sv
rtl/rpt/mi_rpt.sv
