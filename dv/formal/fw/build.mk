# =============================================================================
# build.mk : flow record and hysteresis entry proofs
# =============================================================================

# The harness properties run in Verilator on random traffic and in SymbiYosys
FW_REC_FV_SOURCES := dv/formal/fw/tb_mi_fw_rec_fv.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) \
                     rtl/fw/mi_fw_pkg.sv rtl/fw/mi_fw_rec.sv $(TB_COMMON)/mi_tb_pkg.sv \
                     dv/formal/fw/mi_fw_rec_fv.sv dv/formal/fw/tb_mi_fw_rec_fv.sv

SIM_BUILDS += unit_fw_rec_fv
unit_fw_rec_fv_TOP     := tb_mi_fw_rec_fv
unit_fw_rec_fv_SOURCES := $(FW_REC_FV_SOURCES)

FW_HYST_FV_SOURCES := dv/formal/fw/tb_mi_fw_hyst_fv.vlt rtl/mi_pkg.sv rtl/fw/mi_fw_pkg.sv \
                      rtl/fw/mi_fw_hyst.sv $(TB_COMMON)/mi_tb_pkg.sv dv/formal/fw/mi_fw_hyst_probe.sv \
                      dv/formal/fw/mi_fw_hyst_fv.sv dv/formal/fw/tb_mi_fw_hyst_fv.sv

SIM_BUILDS += unit_fw_hyst_fv
unit_fw_hyst_fv_TOP     := tb_mi_fw_hyst_fv
unit_fw_hyst_fv_SOURCES := $(FW_HYST_FV_SOURCES)

.PHONY: formal-fw
formal-fw:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/fw && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/mi_fw_rec \
	  mi_fw_rec.sby records
	cd dv/formal/fw && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/mi_fw_hyst \
	  mi_fw_hyst.sby entries
