# =============================================================================
# build.mk : equivalence of checksum mutant 15
# =============================================================================
# mutant_copy.py writes the row's fault into a renamed copy under the build
# folder. The miter property runs in Verilator on random traffic and in
# SymbiYosys.
CSUM_EQ_DIR     := $(BUILD)/formal/csum
CSUM_EQ_MUTANT  := $(CSUM_EQ_DIR)/mi_dep_csum_mutant.sv
CSUM_EQ_SOURCES := dv/formal/csum/tb_mi_dep_csum_eq.vlt rtl/mi_pkg.sv rtl/dep/mi_dep_pkg.sv \
                   rtl/common/mi_csa.sv rtl/dep/mi_dep_csum_tree.sv rtl/dep/mi_dep_csum.sv \
                   $(CSUM_EQ_MUTANT) $(TB_COMMON)/mi_tb_pkg.sv dv/formal/csum/mi_dep_csum_eq.sv \
                   dv/formal/csum/tb_mi_dep_csum_eq.sv

$(CSUM_EQ_MUTANT): dv/mutants/mutants.tsv rtl/dep/mi_dep_csum.sv dv/formal/csum/mutant_copy.py
	@mkdir -p $(CSUM_EQ_DIR)
	$(PYTHON) dv/formal/csum/mutant_copy.py --table dv/mutants/mutants.tsv --id 15 --root . \
	  --output $@

SIM_BUILDS += unit_dep_csum_eq
unit_dep_csum_eq_TOP     := tb_mi_dep_csum_eq
unit_dep_csum_eq_SOURCES := $(CSUM_EQ_SOURCES)

$(BUILD)/unit_dep_csum_eq/Vtb: $(CSUM_EQ_MUTANT)

.PHONY: formal-csum
formal-csum: $(CSUM_EQ_MUTANT)
	cd dv/formal/csum && MI_MUTANT_DIR=$(abspath $(CSUM_EQ_DIR)) TMPDIR=/tmp \
	  sby -f --prefix $(abspath $(BUILD))/formal/mi_dep_csum_eq mi_dep_csum_eq.sby bmc
