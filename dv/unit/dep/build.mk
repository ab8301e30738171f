# =============================================================================
# build.mk : deparser unit testbench build
# =============================================================================
# The expected frames come from the reference model's edit function over
# DPI-C, so the model sources are compiled in.

SIM_BUILDS += unit_dep
unit_dep_TOP     := tb_dep
unit_dep_SOURCES := dv/unit/dep/tb_dep.vlt rtl/mi_pkg.sv -f $(COMMON_LIST) -f rtl/dep/dep.f \
                    $(TB_COMMON)/mi_tb_pkg.sv dv/formal/dep/mi_dep_span_check.sv \
                    dv/unit/dep/mi_dep_tb_pkg.sv dv/unit/dep/tb_dep.sv $(MODEL_SOURCES)
unit_dep_FLAGS   := +incdir+dv/model -CFLAGS $(MODEL_CFLAGS)

# Reduced configuration: 16 containers, smaller delay line and result FIFO
SIM_BUILDS += unit_dep_reduced
unit_dep_reduced_TOP     := tb_dep
unit_dep_reduced_SOURCES := $(unit_dep_SOURCES)
unit_dep_reduced_FLAGS   := $(unit_dep_FLAGS) +define+MI_REDUCED

# The full-size build skips the DFG passes of Verilator, which took 157 of the
# 179 CPU seconds of its verilation and saved less than that in the compile.
# Its tests run as fast and write the same coverage data without them.
unit_dep_FLAGS += -fno-dfg

# =============================================================================
# Formal
# =============================================================================
.PHONY: formal-dep
formal-dep:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/dep && sby -f --prefix $(abspath $(BUILD))/formal/mi_dep_span mi_dep_span.sby bmc

# =============================================================================
# Span edit alone
# =============================================================================
# Checked against a byte reference of the insert and delete rule, with the
# byte-conservation properties of the proof bound to it
SIM_BUILDS += unit_dep_span
unit_dep_span_TOP     := tb_span
unit_dep_span_SOURCES := dv/unit/dep/tb_span.vlt rtl/dep/mi_dep_span.sv $(TB_COMMON)/mi_tb_pkg.sv \
                         dv/formal/dep/mi_dep_span_check.sv dv/unit/dep/tb_span.sv
