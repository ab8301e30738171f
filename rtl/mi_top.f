// =============================================================================
// mi_top.f : Marshal-INT full design file list
// =============================================================================
rtl/mi_pkg.sv
-f rtl/common/common.f
-f rtl/rx/rx.f
-f rtl/prs/prs.f
-f rtl/stage/stage.f
-f rtl/tmd/tmd.f
-f rtl/fw/fw.f
-f rtl/dep/dep.f
-f rtl/rpt/rpt.f
-f rtl/csr/csr.f
rtl/mi_top.sv
