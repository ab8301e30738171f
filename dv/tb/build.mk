# =============================================================================
# build.mk : top-level testbench build
# =============================================================================
# Included by the Makefile ahead of its simulation build rules. The reference
# model and the testbench helpers are C, compiled by Verilator as C++.

TB_MODEL_C := $(filter-out %_test.c,$(wildcard dv/model/*.c))

SIM_BUILDS += tb
tb_TOP     := tb_top
tb_SOURCES := dv/tb/tb_waivers.vlt -f rtl/mi_top.f \
              dv/unit/common/mi_secded_ref_pkg.sv dv/tb/tb_pkg.sv dv/tb/tb_top.sv \
              dv/tb/tb_pcap.c dv/tb/tb_prog.c $(TB_MODEL_C)
tb_FLAGS   := --timescale 1ps/1ps +incdir+dv/tb +incdir+dv/model \
              -CFLAGS -I$(CURDIR)/dv/model

# The generated C++ of the full design is compiled at low optimization to
# keep the build within a few minutes. Every file first loads the 105 MB
# precompiled header, about 0.6 CPU seconds, so files are cut at 20,000
# statements (490 files) rather than 5,000 (899 files). Four of the smaller
# files compiled as one took 17% less CPU time at -O1 and 60% less at -O0.
# Functions are still cut at 5,000 statements, so the model code and its
# run time stay the same.
tb_FLAGS   += --output-split 20000 --output-split-cfuncs 5000 $(PRS_UNROLL)
tb_OPT     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# The DFG passes of Verilator are skipped, because they took 220 of the 353 CPU
# seconds of verilation, which each mutant row on this testbench repeats. The
# C++ is then a quarter larger, which costs the full build about as much
# again in the compile, and the tests write the same coverage data.
tb_FLAGS   += -fno-dfg

# =============================================================================
# Reduced configuration
# =============================================================================
# The reduced build runs the testbench on the configuration that is laid out,
# so make gate can run the same test on its netlist. The model is compiled
# for the same sizes, which the testbench checks against mi_pkg at start.
# TB_RAM_PATHS_REDUCED gives the testbench the bit-flip paths of the reduced
# RTL, which the netlist of make gate does not have.
TB_REDUCED_DEFINES := +define+MI_REDUCED +define+TB_RAM_PATHS_REDUCED -CFLAGS -DMI_REDUCED

SIM_BUILDS         += tb_reduced
tb_reduced_TOP     := $(tb_TOP)
tb_reduced_SOURCES := $(tb_SOURCES)
tb_reduced_FLAGS   := $(tb_FLAGS) $(TB_REDUCED_DEFINES)

# The levels of the full-size build. At -O0 the build took 168 CPU seconds
# less, but the three reduced tests took 205 CPU seconds more.
tb_reduced_OPT     := $(tb_OPT)
