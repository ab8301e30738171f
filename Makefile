# =============================================================================
# Makefile : lint, tests and elaboration checks
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD     ?= build
JOBS      ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3

export TMPDIR := /tmp

WAIVERS     := rtl/lint_waivers.vlt
TOP_LIST    := rtl/mi_top.f
COMMON_LIST := rtl/common/common.f
COMMON_TOPS := mi_ram_1p mi_ram_2p mi_fifo_dw mi_secded_enc mi_secded_dec

# slang warnings fail the lint. A waiver is a -Wno-<name> added here with a
# comment above it giving the reason.
SLANG_WAIVERS :=

# =============================================================================
# Shipped builds
# =============================================================================
# The full-size design and the reduced configuration selected by MI_REDUCED.
# Until the top-level file list exists, the common blocks stand in for it.
ifneq ($(wildcard $(TOP_LIST)),)
  DESIGN_LIST := $(TOP_LIST)
  DESIGN_TOPS ?= mi_top
else ifneq ($(wildcard $(COMMON_LIST)),)
  DESIGN_LIST := $(COMMON_LIST)
  DESIGN_TOPS ?= $(COMMON_TOPS)
else
  DESIGN_LIST :=
endif

# The common blocks are several tops, linted together until the top level exists
ifeq ($(words $(DESIGN_TOPS)),1)
  VERILATOR_TOP := --top-module $(DESIGN_TOPS)
else
  VERILATOR_TOP := -Wno-MULTITOP
endif

CONFIGS := full reduced
DEFINES_full    :=
DEFINES_reduced := MI_REDUCED

# =============================================================================
# Simulation builds
# =============================================================================
# A build is named in SIM_BUILDS and gives <name>_TOP and <name>_SOURCES, and
# optionally <name>_FLAGS. <name>_MAIN replaces --binary, for example with
# "--cc --exe path/main.cpp --build" where a C++ main drives DPI-C.
SIM_FLAGS := --timing --assert -Wall --x-assign unique --x-initial unique \
             -j $(JOBS) $(WAIVERS)
SIM_DEPS  := Makefile $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \
             -o -name '*.f' -o -name '*.vlt' -o -name '*.mk' -o -name '*.c' -o -name '*.cpp' -o -name '*.h' \))

TB_COMMON    := dv/unit/common
MACRO_MODELS := $(TB_COMMON)/mi_macro_model_pkg.sv $(TB_COMMON)/mi_macro_models.sv

SIM_BUILDS += unit_ram_1p
unit_ram_1p_TOP     := tb_ram_1p
unit_ram_1p_SOURCES := -f $(COMMON_LIST) $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/tb_ram_1p.sv

SIM_BUILDS += unit_ram_1p_macro
unit_ram_1p_macro_TOP     := tb_ram_1p
unit_ram_1p_macro_SOURCES := $(MACRO_MODELS) $(unit_ram_1p_SOURCES)
unit_ram_1p_macro_FLAGS   := +define+MI_ASAP7_MACROS

SIM_BUILDS += unit_ram_2p
unit_ram_2p_TOP     := tb_ram_2p
unit_ram_2p_SOURCES := -f $(COMMON_LIST) $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/tb_ram_2p.sv

SIM_BUILDS += unit_ram_2p_macro
unit_ram_2p_macro_TOP     := tb_ram_2p
unit_ram_2p_macro_SOURCES := $(MACRO_MODELS) $(unit_ram_2p_SOURCES)
unit_ram_2p_macro_FLAGS   := +define+MI_ASAP7_MACROS

SIM_BUILDS += unit_fifo_dw
unit_fifo_dw_TOP     := tb_fifo_dw
unit_fifo_dw_SOURCES := -f $(COMMON_LIST) $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/tb_fifo_dw.sv

SIM_BUILDS += unit_fifo_dw_macro
unit_fifo_dw_macro_TOP     := tb_fifo_dw
unit_fifo_dw_macro_SOURCES := $(MACRO_MODELS) $(unit_fifo_dw_SOURCES)
unit_fifo_dw_macro_FLAGS   := +define+MI_ASAP7_MACROS

SIM_BUILDS += unit_secded_enc
unit_secded_enc_TOP     := tb_secded_enc
unit_secded_enc_SOURCES := -f $(COMMON_LIST) $(TB_COMMON)/mi_tb_pkg.sv \
                           $(TB_COMMON)/mi_secded_ref_pkg.sv $(TB_COMMON)/tb_secded_enc.sv

SIM_BUILDS += unit_secded_dec
unit_secded_dec_TOP     := tb_secded_dec
unit_secded_dec_SOURCES := -f $(COMMON_LIST) $(TB_COMMON)/mi_tb_pkg.sv \
                           $(TB_COMMON)/mi_secded_ref_pkg.sv $(TB_COMMON)/tb_secded_dec.sv

# Builds of other folders, each in its own build.mk
include $(sort $(wildcard dv/*/build.mk dv/unit/*/build.mk))

define sim_build
.PHONY: $(1)
$(1): $(BUILD)/$(1)/Vtb

$(BUILD)/$(1)/Vtb: $(SIM_DEPS)
	$(VERILATOR) $(or $($(1)_MAIN),--binary) $(SIM_FLAGS) $($(1)_FLAGS) \
	  --top-module $($(1)_TOP) -Mdir $(BUILD)/$(1) -o Vtb $($(1)_SOURCES)
endef

$(foreach build,$(SIM_BUILDS),$(eval $(call sim_build,$(build))))

# =============================================================================
# Lint
# =============================================================================
.PHONY: lint lint-list
lint: lint-list $(addprefix lint-,$(CONFIGS))

lint-list:
	@test -n "$(DESIGN_LIST)" || { echo "ERROR: neither $(TOP_LIST) nor $(COMMON_LIST) exists"; exit 1; }
	@echo "lint: $(DESIGN_LIST), tops $(DESIGN_TOPS)"

define lint_config
.PHONY: lint-$(1)
lint-$(1): lint-list
	$(VERILATOR) --lint-only -Wall $(VERILATOR_TOP) $(WAIVERS) \
	  $(addprefix +define+,$(DEFINES_$(1))) -f $(DESIGN_LIST)
	$(SLANG) -Werror --quiet $(SLANG_WAIVERS) $(addprefix -D ,$(DEFINES_$(1))) -f $(DESIGN_LIST) \
	  $(addprefix --top ,$(DESIGN_TOPS))
endef

$(foreach config,$(CONFIGS),$(eval $(call lint_config,$(config))))

# =============================================================================
# Tests
# =============================================================================
.PHONY: test
test:
	$(PYTHON) dv/run_tests.py --build-root $(BUILD) -j $(JOBS)

# =============================================================================
# Elaboration checks
# =============================================================================
# The behavioural build, and the macro build with the platform macros read as
# black boxes from their Liberty files, so a pin name that the Liberty lacks
# fails here.
ELAB_DIR    := $(BUILD)/elab
MACRO_LIBS  := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib \
               $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib))
ELAB_READ   := read_slang --ignore-assertions -f $(DESIGN_LIST) $(addprefix --top ,$(DESIGN_TOPS))

.PHONY: elab elab-rtl elab-macro
elab: elab-rtl elab-macro

elab-rtl: lint-list
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/rtl.log \
	  -p "$(ELAB_READ); write_rtlil $(ELAB_DIR)/rtl_read.il; script syn/elab.ys"
	$(PYTHON) syn/check_undriven.py $(ELAB_DIR)/rtl_read.il
	@echo "elab-rtl: no latch, loop, undriven or multiply driven net"

elab-macro: lint-list
	@test -n "$(MACRO_LIBS)" || { echo "ERROR: no macro Liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/macro.log \
	  -p "read_liberty -lib $(MACRO_LIBS); $(ELAB_READ) -D MI_ASAP7_MACROS; \
	      write_rtlil $(ELAB_DIR)/macro_read.il; script syn/elab.ys"
	$(PYTHON) syn/check_undriven.py $(ELAB_DIR)/macro_read.il
	@echo "elab-macro: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Synthesis and timing
# =============================================================================
# Each unit is synthesized at full size onto ASAP7 with the RAM wrappers on
# the platform macros, then timed at 360 MHz at the slow corner. One stage
# stands for the six. The top is run with the units as empty boxes and its
# total adds their figures. Outside CI.
SYNTH_DIR     := $(BUILD)/synth
SYNTH_UNITS   := mi_stage mi_dep mi_prs mi_fw mi_rpt mi_rx mi_tmd mi_csr mi_top
SYNTH_BOXES   := mi_rx mi_prs mi_stage mi_tmd mi_fw mi_dep mi_rpt mi_csr
SYNTH_MEM_KB  ?= 8388608
OPENROAD      ?= openroad
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_GZ_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
                 INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                 SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DFF_LIB := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_LIBS    := $(addprefix $(SYNTH_DIR)/lib/,$(notdir $(SYNTH_GZ_LIBS:.gz=))) $(SYNTH_DFF_LIB)

export SYNTH_FILE_LIST  := $(TOP_LIST)
export SYNTH_CELL_LIBS  := $(SYNTH_LIBS)
export SYNTH_DFF_LIB
export SYNTH_MACRO_LIBS := $(MACRO_LIBS)
export SYNTH_ADDER_MAP  := $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
export SYNTH_PERIOD_PS  := 2778
export SYNTH_SDC        := syn/synth/constraints.sdc

.PHONY: synth
.SECONDARY: $(addprefix $(SYNTH_DIR)/,$(addsuffix /netlist.v,$(SYNTH_UNITS)))
synth: $(addprefix $(SYNTH_DIR)/,$(addsuffix /timing.txt,$(SYNTH_UNITS)))
	$(PYTHON) syn/synth/report.py $(SYNTH_DIR) $(SYNTH_UNITS)

# abc reads plain Liberty, so the compressed cell libraries are unpacked first
$(SYNTH_DIR)/lib/%.lib: $(ASAP7_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gzip -dc $< > $@

# Address space is capped so a runaway run stops instead of the machine
$(SYNTH_DIR)/%/netlist.v: $(SIM_DEPS) $(SYNTH_LIBS) syn/synth/synth.tcl
	@test -n "$(MACRO_LIBS)" || { echo "ERROR: no macro Liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(@D)
	SYNTH_UNIT=$* SYNTH_OUT=$(@D) \
	  SYNTH_BLACK_BOXES="$(if $(filter mi_top,$*),$(SYNTH_BOXES))" \
	  /usr/bin/time -v -o $(@D)/time.txt prlimit --as=$$(( $(SYNTH_MEM_KB) * 1024 )) \
	  $(YOSYS) -q -l $(@D)/synth.log -c syn/synth/synth.tcl

$(SYNTH_DIR)/%/timing.txt: $(SYNTH_DIR)/%/netlist.v $(SYNTH_SDC) syn/synth/sta.tcl
	SYNTH_UNIT=$* SYNTH_OUT=$(@D) $(OPENROAD) -no_init -exit syn/synth/sta.tcl > $(@D)/sta.log

# =============================================================================
# Formal
# =============================================================================
# Each proof target lives in the build.mk of its unit.
.PHONY: formal
formal: formal-dep formal-sal

# =============================================================================
# Mutants
# =============================================================================
# Each row of dv/mutants/mutants.tsv is applied to a copy of the tree and run
# against its test, which must fail.
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(JOBS) --build-root $(BUILD)/mutants

# =============================================================================
# Housekeeping
# =============================================================================
.PHONY: clean
clean:
	rm -rf $(BUILD)
