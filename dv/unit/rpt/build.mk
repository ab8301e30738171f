# =============================================================================
# build.mk : report generator unit testbench build
# =============================================================================

SIM_BUILDS += unit_rpt
unit_rpt_TOP     := tb_rpt
unit_rpt_SOURCES := dv/unit/rpt/tb_rpt.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) -f rtl/rpt/rpt.f \
                    $(TB_COMMON)/mi_tb_pkg.sv dv/unit/rpt/mi_rpt_ref_pkg.sv dv/unit/rpt/tb_rpt.sv
