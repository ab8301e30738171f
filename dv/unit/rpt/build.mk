# =============================================================================
# build.mk : report generator unit testbench build
# =============================================================================
# Outcomes, report frames and counters come from the reference model over
# DPI-C, so the model sources are compiled in.

SIM_BUILDS += unit_rpt
unit_rpt_TOP     := tb_rpt
unit_rpt_SOURCES := dv/unit/rpt/tb_rpt.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) -f rtl/rpt/rpt.f \
                    $(TB_COMMON)/mi_tb_pkg.sv dv/unit/rpt/mi_rpt_ref_pkg.sv dv/unit/rpt/tb_rpt.sv \
                    $(MODEL_SOURCES)
unit_rpt_FLAGS   := +incdir+dv/model -CFLAGS $(MODEL_CFLAGS)
