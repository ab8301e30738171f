# =============================================================================
# build.mk : parser unit testbench build
# =============================================================================

PRS_TB_SOURCES := dv/unit/prs/tb_prs.vlt rtl/mi_pkg.sv rtl/common/mi_rb_slave.sv -f rtl/prs/prs.f \
                  $(TB_COMMON)/mi_tb_pkg.sv -Idv/unit/prs dv/unit/prs/mi_prs_tb_pkg.sv \
                  dv/unit/prs/tb_prs.sv

SIM_BUILDS += unit_prs
unit_prs_TOP     := tb_prs
unit_prs_SOURCES := $(PRS_TB_SOURCES)
unit_prs_FLAGS   := $(PRS_UNROLL)

# Reduced configuration: 16 containers
SIM_BUILDS += unit_prs_reduced
unit_prs_reduced_TOP     := tb_prs
unit_prs_reduced_SOURCES := $(PRS_TB_SOURCES)
unit_prs_reduced_FLAGS   := $(PRS_UNROLL) +define+MI_REDUCED
