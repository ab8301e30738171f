# =============================================================================
# build.mk : telemetry metadata unit testbench build
# =============================================================================

SIM_BUILDS += unit_tmd
unit_tmd_TOP     := tb_tmd
unit_tmd_SOURCES := dv/unit/tmd/tb_tmd.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) -f rtl/tmd/tmd.f \
                    $(TB_COMMON)/mi_tb_pkg.sv dv/unit/tmd/mi_tmd_tb_pkg.sv dv/unit/tmd/tb_tmd.sv

# Reduced configuration: sixteen containers, so some User word selects are empty
SIM_BUILDS += unit_tmd_reduced
unit_tmd_reduced_TOP     := tb_tmd
unit_tmd_reduced_SOURCES := $(unit_tmd_SOURCES)
unit_tmd_reduced_FLAGS   := +define+MI_REDUCED
