# =============================================================================
# build.mk : configuration unit testbench build
# =============================================================================

CSR_TB_SOURCES := dv/unit/csr/tb_csr.vlt rtl/mi_pkg.sv rtl/common/mi_rb_slave.sv -f rtl/csr/csr.f \
                  $(TB_COMMON)/mi_tb_pkg.sv dv/unit/csr/mi_csr_ref_pkg.sv \
                  -Idv/unit/csr dv/unit/csr/tb_csr.sv dv/unit/csr/tb_csr_regs.c

# The testbench reads register offsets from the software header over DPI-C
SIM_BUILDS += unit_csr
unit_csr_TOP     := tb_csr
unit_csr_SOURCES := $(CSR_TB_SOURCES)
unit_csr_FLAGS   := -CFLAGS -I$(CURDIR)/sw

# Reduced configuration: one stage and six RAMs
SIM_BUILDS += unit_csr_reduced
unit_csr_reduced_TOP     := tb_csr
unit_csr_reduced_SOURCES := $(CSR_TB_SOURCES)
unit_csr_reduced_FLAGS   := -CFLAGS -I$(CURDIR)/sw +define+MI_REDUCED

# The register header compiles alone and in C++ without a warning
.PHONY: csr_header
csr_header: $(BUILD)/csr_header/mi_regs_c.o

$(BUILD)/csr_header/mi_regs_c.o: sw/mi_regs.h dv/unit/csr/tb_csr_regs.c
	@mkdir -p $(@D)
	gcc -std=c99 -Wall -Wextra -Werror -pedantic -Isw -c dv/unit/csr/tb_csr_regs.c -o $@
	g++ -std=c++11 -Wall -Wextra -Werror -pedantic -Isw -x c++ -c dv/unit/csr/tb_csr_regs.c \
	  -o $(@D)/mi_regs_cxx.o

$(BUILD)/unit_csr/Vtb $(BUILD)/unit_csr_reduced/Vtb: $(BUILD)/csr_header/mi_regs_c.o
