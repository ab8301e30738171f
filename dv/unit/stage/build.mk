# =============================================================================
# build.mk : match-action stage testbench against the reference model
# =============================================================================

STAGE_TB_MODEL_C := $(filter-out %_test.c %_dpi.c,$(wildcard dv/model/*.c))

SIM_BUILDS += unit_stage
unit_stage_TOP     := tb_stage
unit_stage_SOURCES := dv/unit/stage/tb_stage.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) -f rtl/stage/stage.f \
                      $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/mi_secded_ref_pkg.sv \
                      dv/unit/stage/tb_stage.sv dv/unit/stage/tb_stage_dpi.c $(STAGE_TB_MODEL_C)
unit_stage_FLAGS   := -CFLAGS -I$(CURDIR)/dv/model
