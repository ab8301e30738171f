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

# =============================================================================
# Compiler cache
# =============================================================================
# Every build compiles the same Verilator runtime, and a mutant copy of the
# tree compiles mostly the same model as the main build. The cache sits in
# the build folder because HOME can be empty, and paths are hashed relative
# to the tree so that the copies under $(BUILD)/mutants hit it.
ifneq ($(shell command -v ccache),)
  export OBJCACHE          := ccache
  export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
  export CCACHE_BASEDIR    ?= $(CURDIR)
  export CCACHE_NOHASHDIR  := 1
  export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_MAXSIZE    ?= 8G
endif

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

# Every test build carries line, branch and cover-point coverage, so the
# runs of make test also give the coverage data.
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.vlt
COVERAGE_FLAGS      := --coverage-line --coverage-user $(COVERAGE_EXCLUSIONS)

# Verilator groups its output files by the -j count unless told otherwise,
# which left a mutant copy built with -j 1 to compile the whole top-level
# model as one file, and missed the cache. The files stay ungrouped.
SIM_FLAGS := --timing --assert -Wall --x-assign unique --x-initial unique \
             -j $(JOBS) --output-groups 0 $(WAIVERS) $(COVERAGE_FLAGS)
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
	@mkdir -p $(BUILD)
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

# Each configuration is two independent targets, so make -j runs all four
# linters at once.
define lint_config
.PHONY: lint-$(1) lint-$(1)-verilator lint-$(1)-slang
lint-$(1): lint-$(1)-verilator lint-$(1)-slang

lint-$(1)-verilator: lint-list
	$(VERILATOR) --lint-only -Wall $(VERILATOR_TOP) $(WAIVERS) \
	  $(addprefix +define+,$(DEFINES_$(1))) -f $(DESIGN_LIST)

lint-$(1)-slang: lint-list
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
# Coverage
# =============================================================================
# make coverage runs the tests and then checks their merged data. Given with
# make test, it reuses that run. coverage-report checks the data already in
# $(BUILD)/coverage. A failing test is reported by make test, not here.
COVERAGE_MIN := 90

.PHONY: coverage coverage-run coverage-report
coverage: $(if $(filter test,$(MAKECMDGOALS)),test,coverage-run)
	@$(MAKE) --no-print-directory coverage-report

coverage-run:
	-$(PYTHON) dv/run_tests.py --build-root $(BUILD) -j $(JOBS)

coverage-report:
	$(PYTHON) dv/check_coverage.py --data-dir $(BUILD)/coverage \
	  --results $(BUILD)/logs/results.txt --builds "$(SIM_BUILDS)" \
	  --out $(BUILD)/coverage_report --minimum $(COVERAGE_MIN)

# =============================================================================
# Elaboration checks
# =============================================================================
# The behavioural build, and the macro build with the platform macros read as
# black boxes from their Liberty files, so a pin name that the Liberty lacks
# fails here. The two passes are independent, so make -j runs them at once.
# Only the buffer cells of the design as read are written out, because the
# undriven check needs nothing else and the whole design is over 100 MB.
ELAB_DIR    := $(BUILD)/elab
MACRO_LIBS  := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib \
               $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib))
ELAB_READ   := read_slang --ignore-assertions -f $(DESIGN_LIST) $(addprefix --top ,$(DESIGN_TOPS))
ELAB_BUFFERS = select t:$$buf; write_rtlil -selected $(ELAB_DIR)/$(1)_buffers.il; select -clear

.PHONY: elab elab-rtl elab-macro
elab: elab-rtl elab-macro

elab-rtl: lint-list
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/rtl.log \
	  -p '$(ELAB_READ); $(call ELAB_BUFFERS,rtl); script syn/elab.ys'
	$(PYTHON) syn/check_undriven.py $(ELAB_DIR)/rtl_buffers.il
	@echo "elab-rtl: no latch, loop, undriven or multiply driven net"

elab-macro: lint-list
	@test -n "$(MACRO_LIBS)" || { echo "ERROR: no macro Liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/macro.log \
	  -p 'read_liberty -lib $(MACRO_LIBS); $(ELAB_READ) -D MI_ASAP7_MACROS; $(call ELAB_BUFFERS,macro); script syn/elab.ys'
	$(PYTHON) syn/check_undriven.py $(ELAB_DIR)/macro_buffers.il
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
SYNTH_MEM_KB  ?= 9437184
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
formal: formal-dep formal-sal formal-fifo formal-csum

# =============================================================================
# Mutants
# =============================================================================
# Each row of dv/mutants/mutants.tsv is applied to a copy of the tree and run
# against its test, which must fail.
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(JOBS) --build-root $(BUILD)/mutants

# =============================================================================
# Layout and gate-level checks
# =============================================================================
# make pnr runs the stock OpenROAD flow on each design of PNR_DESIGNS in the
# reduced configuration, from syn/pnr/config.mk and syn/pnr/constraint.sdc.
# check_pnr.py then requires every net routed, no router DRC violation and no
# negative setup or hold slack at the WC and BC corners. It runs outside CI.
# The flow is run under an address-space limit so that a runaway run dies.
PNR_DESIGNS ?= mi_csr mi_tmd
PNR_DIR     := $(abspath $(BUILD))/pnr
PNR_CORES   ?= 3
PNR_MEMORY  ?= 10000000000

# make gate runs checks on the synthesized netlist that the flow wrote. The
# Icarus testbench releases reset from unknown state and requires every
# control output known. The unit testbench runs its listed tests on the
# netlist in place of the RTL, through a wrapper in dv/gate that delays the
# netlist outputs past the clock edge.
STDCELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_FLAGS     := --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
                  --x-initial unique -j $(JOBS) +define+MI_REDUCED -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
gate_netlist    = $(PNR_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

GATE_TB_mi_csr    := tb_csr
GATE_TESTS_mi_csr := csr_directed_reduced
GATE_SOURCES_mi_csr := dv/unit/csr/tb_csr.vlt rtl/mi_pkg.sv rtl/csr/mi_csr_pkg.sv \
                       $(TB_COMMON)/mi_tb_pkg.sv dv/unit/csr/mi_csr_ref_pkg.sv -Idv/unit/csr \
                       dv/unit/csr/tb_csr.sv dv/unit/csr/tb_csr_regs.c -CFLAGS -I$(CURDIR)/sw

GATE_TB_mi_tmd    := tb_tmd
GATE_TESTS_mi_tmd := tmd_all_reduced
GATE_SOURCES_mi_tmd := dv/unit/tmd/tb_tmd.vlt rtl/mi_pkg.sv $(TB_COMMON)/mi_tb_pkg.sv \
                       dv/unit/tmd/mi_tmd_tb_pkg.sv dv/unit/tmd/tb_tmd.sv

.PHONY: pnr gate
pnr: $(addprefix pnr-,$(PNR_DESIGNS))
gate: $(addprefix gate-reset-,$(PNR_DESIGNS)) $(addprefix gate-test-,$(PNR_DESIGNS))

define pnr_design
.PHONY: pnr-$(1) gate-reset-$(1) gate-test-$(1)
pnr-$(1):
	prlimit --as=$(PNR_MEMORY) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  DESIGN_NAME=$(1) WORK_HOME=$(PNR_DIR)/$(1) NUM_CORES=$(PNR_CORES) finish
	$(PYTHON) syn/pnr/check_pnr.py --work $(PNR_DIR)/$(1) --design $(1)

gate-reset-$(1):
	@test -f $(call gate_netlist,$(1)) || { echo "ERROR: no netlist, run make pnr-$(1)"; exit 1; }
	@mkdir -p $(BUILD)/gate_reset_$(1)
	iverilog -g2012 -DMI_REDUCED -DMI_GATE_$(shell echo $(1) | tr a-z A-Z) \
	  -o $(BUILD)/gate_reset_$(1)/tb.vvp rtl/mi_pkg.sv dv/gate/tb_gate_reset.sv \
	  $(call gate_netlist,$(1)) $(STDCELL_MODELS) 2>&1 | grep -v "sorry: ifnone" || true
	vvp -n $(BUILD)/gate_reset_$(1)/tb.vvp | tee $(BUILD)/gate_reset_$(1)/run.log
	grep -q '^PASS:' $(BUILD)/gate_reset_$(1)/run.log

gate-test-$(1):
	@test -f $(call gate_netlist,$(1)) || { echo "ERROR: no netlist, run make pnr-$(1)"; exit 1; }
	@mkdir -p $(BUILD)/gate_test_$(1)
	sed 's/^module $(1)(/module $(1)_netlist(/' $(call gate_netlist,$(1)) > $(BUILD)/gate_test_$(1)/netlist.v
	$(VERILATOR) --binary $(GATE_FLAGS) --top-module $(GATE_TB_$(1)) -Mdir $(BUILD)/gate_test_$(1) \
	  -o Vtb $(BUILD)/gate_test_$(1)/netlist.v $(STDCELL_MODELS) $(GATE_SOURCES_$(1)) dv/gate/gate_$(1).sv
	@for test in $(GATE_TESTS_$(1)); do \
	  log=$(BUILD)/gate_test_$(1)/$$$$test.log; \
	  status=0; \
	  $(BUILD)/gate_test_$(1)/Vtb +verilator+rand+reset+2 $$$$(awk -v name=$$$$test \
	    '$$$$1 == name { for (i = 3; i <= NF; i++) printf "%s ", $$$$i }' dv/tests.txt) \
	    > $$$$log 2>&1 || status=$$$$?; \
	  if [ $$$$status -ne 0 ] || grep -qE 'ERROR|FATAL|%Error|%Fatal' $$$$log \
	      || ! grep -q '^ *TEST PASSED *$$$$' $$$$log; then \
	    echo "gate-test-$(1): $$$$test FAIL, see $$$$log"; exit 1; \
	  fi; \
	  echo "gate-test-$(1): $$$$test PASS"; \
	done
endef

$(foreach design,$(PNR_DESIGNS),$(eval $(call pnr_design,$(design))))

# =============================================================================
# Housekeeping
# =============================================================================
.PHONY: clean
clean:
	rm -rf $(BUILD)
