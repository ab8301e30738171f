// ============================================================================
// gate_mi_top.vlt : hierarchical blocks of the mi_top netlist
// ============================================================================
`verilator_config

// Each unit netlist is verilated alone, so that no one Verilator run holds
// the whole top. A block instantiated more than once (mi_prs_step) is
// verilated once for all of its instances.
hier_block -module "mi_rx"
hier_block -module "mi_prs_step"
hier_block -module "mi_prs_extract"
hier_block -module "mi_prs"
hier_block -module "mi_stage"
hier_block -module "mi_tmd"
hier_block -module "mi_fw"
hier_block -module "mi_dep_span"
hier_block -module "mi_dep_wb"
hier_block -module "mi_dep_csum"
hier_block -module "mi_dep"
hier_block -module "mi_rpt"
hier_block -module "mi_csr"
