# =============================================================================
# build.mk : double-width FIFO order and RAM port proof
# =============================================================================

# The harness properties run in Verilator on random traffic and in SymbiYosys
FIFO_FV_SOURCES := dv/formal/fifo/tb_mi_fifo_dw_fv.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) \
                   $(TB_COMMON)/mi_tb_pkg.sv dv/formal/fifo/mi_fifo_dw_fv.sv \
                   dv/formal/fifo/tb_mi_fifo_dw_fv.sv

SIM_BUILDS += unit_fifo_dw_fv
unit_fifo_dw_fv_TOP     := tb_mi_fifo_dw_fv
unit_fifo_dw_fv_SOURCES := $(FIFO_FV_SOURCES)
unit_fifo_dw_fv_FLAGS   := -GDEPTH=8

# DEPTH 8 is the smallest that uses the RAM, because the output stage and
# the input register hold six entries. Task depth10 also proves a RAM of a
# word count that is not a power of two, in about two minutes.
FIFO_SBY_TASKS ?= depth8

.PHONY: formal-fifo
formal-fifo:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/fifo && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/mi_fifo_dw \
	  mi_fifo_dw.sby $(FIFO_SBY_TASKS)
