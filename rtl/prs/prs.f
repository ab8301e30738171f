// =============================================================================
// prs.f : parser unit
// =============================================================================
rtl/prs/mi_prs_pkg.sv
rtl/prs/mi_prs_pick.sv
rtl/prs/mi_prs_bank.sv
rtl/prs/mi_prs_step.sv
rtl/prs/mi_prs_extract.sv
rtl/prs/mi_prs.sv
