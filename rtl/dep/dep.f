// =============================================================================
// dep.f : deparser and inserter
// =============================================================================
rtl/dep/mi_dep_pkg.sv
rtl/dep/mi_dep_csum_tree.sv
rtl/dep/mi_dep_csum.sv
rtl/dep/mi_dep_wb.sv
rtl/dep/mi_dep_hdr.sv
rtl/dep/mi_dep_span.sv
rtl/dep/mi_dep.sv
