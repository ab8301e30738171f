# =============================================================================
# build.mk : delay line and header-result FIFO credit proof
# =============================================================================

# The harness properties run in Verilator on random traffic and in SymbiYosys
CREDIT_FV_SOURCES := dv/formal/credit/tb_mi_credit_fv.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) \
                     -f rtl/rx/rx.f $(TB_COMMON)/mi_tb_pkg.sv dv/formal/credit/mi_rx_probe.sv \
                     dv/formal/credit/mi_credit_fv.sv dv/formal/credit/tb_mi_credit_fv.sv

SIM_BUILDS += unit_credit_fv
unit_credit_fv_TOP     := tb_mi_credit_fv
unit_credit_fv_SOURCES := $(CREDIT_FV_SOURCES)
unit_credit_fv_FLAGS   := +define+MI_REDUCED

.PHONY: formal-credit
formal-credit:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/credit && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/mi_credit \
	  mi_credit.sby reduced
