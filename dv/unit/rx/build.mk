# =============================================================================
# build.mk : receive unit testbench build
# =============================================================================

SIM_BUILDS += unit_rx
unit_rx_TOP     := tb_rx
unit_rx_SOURCES := dv/unit/rx/tb_rx.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) -f rtl/rx/rx.f \
                   $(TB_COMMON)/mi_tb_pkg.sv dv/unit/rx/mi_rx_ref_pkg.sv dv/unit/rx/tb_rx.sv

# Reduced configuration: smaller delay line and header-result FIFO
SIM_BUILDS += unit_rx_reduced
unit_rx_reduced_TOP     := tb_rx
unit_rx_reduced_SOURCES := $(unit_rx_SOURCES)
unit_rx_reduced_FLAGS   := +define+MI_REDUCED
