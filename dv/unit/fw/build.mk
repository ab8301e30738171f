# =============================================================================
# build.mk : flow watch unit testbench builds
# =============================================================================

FW_TB_SOURCES := dv/unit/fw/tb_fw.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) rtl/tmd/mi_hop_latency.sv \
                 -f rtl/fw/fw.f $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/mi_secded_ref_pkg.sv \
                 dv/unit/fw/mi_fw_ref_pkg.sv dv/unit/fw/tb_fw_env_pkg.sv dv/unit/fw/tb_fw.sv \
                 $(MODEL_SOURCES)
FW_TB_FLAGS   := +incdir+dv/model -CFLAGS $(MODEL_CFLAGS)

# Full size
SIM_BUILDS += unit_fw
unit_fw_TOP     := tb_fw
unit_fw_SOURCES := $(FW_TB_SOURCES)
unit_fw_FLAGS   := $(FW_TB_FLAGS)

# 256 records and 16 containers, so flows collide all the time
SIM_BUILDS += unit_fw_reduced
unit_fw_reduced_TOP     := tb_fw
unit_fw_reduced_SOURCES := $(FW_TB_SOURCES)
unit_fw_reduced_FLAGS   := $(FW_TB_FLAGS) +define+MI_REDUCED -CFLAGS -DMI_REDUCED
