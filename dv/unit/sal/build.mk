# =============================================================================
# build.mk : stateful ALU unit testbench and forwarding proof
# =============================================================================

SAL_TB_SOURCES := dv/unit/sal/tb_sal.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) rtl/stage/mi_sal.sv \
                  $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/mi_secded_ref_pkg.sv dv/unit/sal/tb_sal.sv

# Full size, as the stage uses it
SIM_BUILDS += unit_sal
unit_sal_TOP     := tb_sal
unit_sal_SOURCES := $(SAL_TB_SOURCES)

# Shortest read-to-execute distance and a small array
SIM_BUILDS += unit_sal_short
unit_sal_short_TOP     := tb_sal
unit_sal_short_SOURCES := $(SAL_TB_SOURCES)
unit_sal_short_FLAGS   := -GWORDS=16 -GRD_TO_EX=2

# =============================================================================
# Forwarding proof
# =============================================================================
# The harness properties run in Verilator on random traffic, for both depths
# of the proof, and in SymbiYosys.
SAL_FV_SOURCES := dv/formal/sal/tb_mi_sal_fv.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) \
                  rtl/stage/mi_sal.sv $(TB_COMMON)/mi_tb_pkg.sv dv/formal/sal/mi_sal_fv.sv \
                  dv/formal/sal/tb_mi_sal_fv.sv

SIM_BUILDS += unit_sal_fv_short
unit_sal_fv_short_TOP     := tb_mi_sal_fv
unit_sal_fv_short_SOURCES := $(SAL_FV_SOURCES)
unit_sal_fv_short_FLAGS   := -GRD_TO_EX=2

SIM_BUILDS += unit_sal_fv_stage
unit_sal_fv_stage_TOP     := tb_mi_sal_fv
unit_sal_fv_stage_SOURCES := $(SAL_FV_SOURCES)
unit_sal_fv_stage_FLAGS   := -GRD_TO_EX=6

SAL_SBY_TASKS := short stage

.PHONY: formal-sal
formal-sal:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/sal && sby -f --prefix $(abspath $(BUILD))/formal/mi_sal mi_sal.sby $(SAL_SBY_TASKS)
