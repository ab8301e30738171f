# =============================================================================
# build.mk : exact-match unit testbench
# =============================================================================

EM_RTL := rtl/mi_pkg.sv -f $(COMMON_LIST) rtl/stage/mi_stage_pkg.sv \
          rtl/stage/mi_em_bank.sv rtl/stage/mi_em.sv

EM_TB_SOURCES := dv/unit/em/tb_em.vlt $(EM_RTL) -I$(TB_COMMON) $(TB_COMMON)/mi_tb_pkg.sv \
                 $(TB_COMMON)/mi_secded_ref_pkg.sv dv/unit/em/mi_em_ref_pkg.sv dv/unit/em/tb_em.sv

# Full size, 512 rows a bank
SIM_BUILDS += unit_em
unit_em_TOP     := tb_em
unit_em_SOURCES := $(EM_TB_SOURCES)

# Reduced configuration, 16 rows a bank
SIM_BUILDS += unit_em_reduced
unit_em_reduced_TOP     := tb_em
unit_em_reduced_SOURCES := $(EM_TB_SOURCES)
unit_em_reduced_FLAGS   := +define+MI_REDUCED
