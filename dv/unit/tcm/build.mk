# =============================================================================
# build.mk : ternary-match unit testbench
# =============================================================================

TCM_TB_SOURCES := dv/unit/tcm/tb_tcm.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) rtl/stage/mi_stage_pkg.sv \
                  rtl/stage/mi_tcm.sv -I$(TB_COMMON) $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/mi_secded_ref_pkg.sv \
                  dv/unit/tcm/tb_tcm.sv

# Full size, 64 entries
SIM_BUILDS += unit_tcm
unit_tcm_TOP     := tb_tcm
unit_tcm_SOURCES := $(TCM_TB_SOURCES)

# Reduced configuration, 8 entries
SIM_BUILDS += unit_tcm_reduced
unit_tcm_reduced_TOP     := tb_tcm
unit_tcm_reduced_SOURCES := $(TCM_TB_SOURCES)
unit_tcm_reduced_FLAGS   := +define+MI_REDUCED
