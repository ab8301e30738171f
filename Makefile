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

# C++ optimization of the model. Verilator emits the initial block of a unit
# testbench as one coroutine of up to 200,000 lines, which took gcc up to 17
# minutes at the default -Os. dv/sim_opt.mk compiles the files holding one at
# -O0 and the rest of a unit build at -O1. A build can set <name>_OPT. The
# run-time library has one level in every build, so that it comes from the
# cache.
SIM_OPT := -f $(CURDIR)/dv/sim_opt.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Each parser step writes its winner tree in a loop over the two banks, whose
# body is past the default unroll limit. Left as a loop, every write became a
# variable-offset insert into a 14,986-bit vector, which took about half the
# time of a top-level test, and the parser's C++ was twice the size. Builds
# that hold the parser raise the limit.
PRS_UNROLL := --unroll-stmts 1000000
SIM_DEPS  := Makefile $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \
             -o -name '*.f' -o -name '*.vlt' -o -name '*.mk' -o -name '*.c' -o -name '*.cpp' -o -name '*.h' \))

TB_COMMON    := dv/unit/common
MACRO_MODELS := $(TB_COMMON)/mi_macro_model_pkg.sv $(TB_COMMON)/mi_macro_models.sv
TB_CASES     := $(TB_COMMON)/mi_tb_pkg.sv $(TB_COMMON)/tb_case_control.sv

# The register slave and the sweep write port of the common list take
# their types and widths from mi_pkg, so every read of the list takes it first
SIM_BUILDS += unit_ram_1p
unit_ram_1p_TOP     := tb_ram_1p
unit_ram_1p_SOURCES := rtl/mi_pkg.sv -f $(COMMON_LIST) $(TB_CASES) $(TB_COMMON)/tb_read_check.sv \
                       $(TB_COMMON)/tb_ram_1p.sv

SIM_BUILDS += unit_ram_1p_macro
unit_ram_1p_macro_TOP     := tb_ram_1p
unit_ram_1p_macro_SOURCES := $(MACRO_MODELS) $(unit_ram_1p_SOURCES)
unit_ram_1p_macro_FLAGS   := +define+MI_ASAP7_MACROS

SIM_BUILDS += unit_ram_2p
unit_ram_2p_TOP     := tb_ram_2p
unit_ram_2p_SOURCES := rtl/mi_pkg.sv -f $(COMMON_LIST) $(TB_CASES) $(TB_COMMON)/tb_read_check.sv \
                       $(TB_COMMON)/tb_ram_2p.sv

SIM_BUILDS += unit_ram_2p_macro
unit_ram_2p_macro_TOP     := tb_ram_2p
unit_ram_2p_macro_SOURCES := $(MACRO_MODELS) $(unit_ram_2p_SOURCES)
unit_ram_2p_macro_FLAGS   := +define+MI_ASAP7_MACROS

SIM_BUILDS += unit_fifo_dw
unit_fifo_dw_TOP     := tb_fifo_dw
unit_fifo_dw_SOURCES := rtl/mi_pkg.sv -f $(COMMON_LIST) $(TB_CASES) $(TB_COMMON)/tb_fifo_dw.sv

SIM_BUILDS += unit_fifo_dw_macro
unit_fifo_dw_macro_TOP     := tb_fifo_dw
unit_fifo_dw_macro_SOURCES := $(MACRO_MODELS) $(unit_fifo_dw_SOURCES)
unit_fifo_dw_macro_FLAGS   := +define+MI_ASAP7_MACROS

SIM_BUILDS += unit_secded_enc
unit_secded_enc_TOP     := tb_secded_enc
unit_secded_enc_SOURCES := rtl/mi_pkg.sv -f $(COMMON_LIST) $(TB_CASES) \
                           $(TB_COMMON)/mi_secded_ref_pkg.sv $(TB_COMMON)/tb_secded_enc.sv

SIM_BUILDS += unit_secded_dec
unit_secded_dec_TOP     := tb_secded_dec
unit_secded_dec_SOURCES := rtl/mi_pkg.sv -f $(COMMON_LIST) $(TB_CASES) \
                           $(TB_COMMON)/mi_secded_ref_pkg.sv $(TB_COMMON)/tb_secded_dec.sv

# Builds of other folders, each in its own build.mk
include $(sort $(wildcard dv/*/build.mk dv/unit/*/build.mk))

define sim_build
.PHONY: $(1)
$(1): $(BUILD)/$(1)/Vtb

$(BUILD)/$(1)/Vtb: $(SIM_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(or $($(1)_MAIN),--binary) $(SIM_FLAGS) $($(1)_FLAGS) \
	  -MAKEFLAGS '$(or $($(1)_OPT),$(SIM_OPT))' \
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
# linters at once. Verilator runs its whole optimization pipeline even for
# --lint-only, and on the full-size design the DFG passes took three
# quarters of the time. -fno-dfg skips them. They run after the width,
# undriven, latch and other lint passes and only simplify logic, so the
# passes after them see more logic, not less, and no warning can be lost.
define lint_config
.PHONY: lint-$(1) lint-$(1)-verilator lint-$(1)-slang
lint-$(1): lint-$(1)-verilator lint-$(1)-slang

lint-$(1)-verilator: lint-list
	$(VERILATOR) --lint-only -Wall -fno-dfg $(VERILATOR_TOP) $(WAIVERS) \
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
# fails here. read_slang elaborates the design into one flat module and
# lowers every process itself, so syn/elab.ys checks that netlist as read.
# proc, flatten and opt_clean, which an earlier script ran first, changed
# nothing that check looks at and took about a fifth of the run. Without
# opt_clean the unused logic is checked as well. Only the buffer cells and the arrays
# of the design as read are written out, because the undriven check and the
# list of RAM wrapper sizes need nothing else.
#
# The macro build differs from the behavioural build only inside the RAM
# wrappers, which are the only files that test MI_ASAP7_MACROS (checked
# below). Every wrapper size that the design uses is elaborated alone in the
# macro build and given the same checks, and in addition must have no
# combinational path from an input to an output. The rest of the design is
# the same logic in both builds, and no loop, second driver or undriven bit
# can cross a wrapper port without one of these checks failing, so the two
# passes together cover the whole macro build at a fraction of its cost.
# slang then elaborates the whole macro build against black-box stubs written
# from the Liberty files, so every macro instance of the design has its pins
# checked.
#
# The check pass takes about 150 of the 240 CPU seconds of make elab-rtl. Its
# loop check gives a cell one edge per bit and copies the whole port for each
# edge, so the cost grows with the square of the cell width. A field write at
# a variable index into a wide packed array becomes $demux and $bwmux cells of
# the whole array's width, which is why mi_prs_bank writes its two banks
# (19,688 bits) entry by entry.
# read_slang --keep-hierarchy does not reduce the work, because it writes one
# module per instance, not one per parameter set.
ELAB_DIR          := $(BUILD)/elab
MACRO_LIBS        := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib \
                     $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib))
MACRO_DEFINE_USES := rtl/common/mi_ram_1p.sv rtl/common/mi_ram_2p.sv rtl/common/mi_ram_tiles.sv
ELAB_READ         := read_slang --ignore-assertions -f $(DESIGN_LIST) $(addprefix --top ,$(DESIGN_TOPS))
ELAB_DUMP          = select t:$(2)$$buf m:*; write_rtlil -selected $(1); select -clear

# The cone from the inputs stops at flip-flop and macro outputs
ELAB_NO_THROUGH   := select -assert-none i:* %co*:-[Q,rd_out,rdata_out] o:* %i

.PHONY: elab elab-rtl elab-macro
elab: elab-rtl elab-macro

elab-rtl: lint-list
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/rtl.log \
	  -p '$(ELAB_READ); $(call ELAB_DUMP,$(ELAB_DIR)/rtl_buffers.il); script syn/elab.ys'
	$(PYTHON) syn/check_undriven.py $(ELAB_DIR)/rtl_buffers.il --rams $(ELAB_DIR)/rams.txt
	@echo "elab-rtl: no latch, loop, undriven or multiply driven net"

elab-macro: elab-rtl
	@test -n "$(MACRO_LIBS)" || { echo "ERROR: no macro Liberty files under $(FLOW_HOME)"; exit 1; }
	@uses="$$(grep -rl --include='*.sv' MI_ASAP7_MACROS rtl | sort | xargs)"; \
	  test "$$uses" = "$(sort $(MACRO_DEFINE_USES))" || \
	  { echo "ERROR: MI_ASAP7_MACROS is tested in $$uses, not only in the RAM wrappers"; exit 1; }
	$(YOSYS) -q -p 'read_liberty -lib $(MACRO_LIBS); write_verilog -blackboxes $(ELAB_DIR)/macro_stubs.v'
	$(SLANG) -Werror --quiet -D MI_ASAP7_MACROS -f $(DESIGN_LIST) $(ELAB_DIR)/macro_stubs.v \
	  $(addprefix --top ,$(DESIGN_TOPS))
	@while read -r module words width; do \
	  name=$(ELAB_DIR)/macro_$${module}_$${words}x$${width}; \
	  echo "elab-macro: $$module WORDS=$$words WIDTH=$$width"; \
	  $(YOSYS) -q -l $$name.log -p "read_liberty -lib $(MACRO_LIBS); \
	    read_slang --ignore-assertions -D MI_ASAP7_MACROS rtl/mi_pkg.sv -f $(COMMON_LIST) --top $$module \
	    -G WORDS=$$words -G WIDTH=$$width; $(call ELAB_DUMP,$$name.il,\); \
	    script syn/elab.ys; $(ELAB_NO_THROUGH)" || exit 1; \
	  $(PYTHON) syn/check_undriven.py $$name.il || exit 1; \
	done < $(ELAB_DIR)/rams.txt
	@echo "elab-macro: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Synthesis and timing
# =============================================================================
# Each unit is synthesized at full size onto ASAP7 with the RAM wrappers on
# the platform macros, then timed at 360 MHz at the slow corner. Outside CI.
#
# A unit too large to synthesize flat in memory is built by parts. Each part
# is a module synthesized once as its own top, and the unit is synthesized
# with the parts as boxes and then linked with their netlists, so a parse
# step is mapped once for its twelve instances. A part's parameters must
# match its instance, and the link fails on a port of another width.
#
# The top is synthesized with the units as boxes. A flat link of every unit
# netlist would not fit in memory, so each unit run writes a timing model of
# its boundary after repair, and the top run times the glue with those
# models in place of the units. The six stages differ only in the STAGE
# constant, so one mi_stage model serves all of them.
SYNTH_DIR      := $(BUILD)/synth
# Longest chains of runs first, so that with -j2 they start first
SYNTH_UNITS    := mi_dep mi_prs mi_stage mi_fw mi_rpt mi_tmd mi_csr mi_rx mi_top
SYNTH_BOXES    := mi_rx mi_prs mi_stage mi_tmd mi_fw mi_dep mi_rpt mi_csr
SYNTH_MEM_KB   ?= 9437184
STA_MEM_KB     ?= 10485760
OPENROAD       ?= openroad
ASAP7_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_GZ_LIBS  := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DFF_LIB  := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_LIBS     := $(addprefix $(SYNTH_DIR)/lib/,$(notdir $(SYNTH_GZ_LIBS:.gz=))) $(SYNTH_DFF_LIB)

# Synthesis reads only these, so a test or Makefile edit leaves the netlists
SYNTH_RTL      := $(shell find rtl -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \))
SYNTH_DEPS     := $(SYNTH_RTL) $(SYNTH_LIBS) $(MACRO_LIBS) $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v \
                  syn/synth/synth.tcl

# Parts of each unit
SYNTH_PARTS_mi_prs      := mi_prs_step mi_prs_extract
SYNTH_PARTS_mi_dep      := mi_dep_span mi_dep_wb mi_dep_csum
SYNTH_PARTS_mi_dep_csum := mi_dep_csum_tree

# mi_act is synthesized alone only for its reduced cell count, with one
# operation synthesized once for its four instances
SYNTH_PARTS_mi_act      := mi_act_op
SYNTH_PARTS_mi_top      := $(SYNTH_BOXES)

# Span edit head width is SB_HEAD_W, the egress port and queue ID bits
SYNTH_PARAMS_mi_dep_span := HEAD_W=22

synth_parts    = $(foreach part,$(SYNTH_PARTS_$(1)),$(SYNTH_DIR)/$(part)/netlist.v)

# =============================================================================
# Memory caps
# =============================================================================
# Without -j the runs of make synth go one at a time in make order, so the
# peak of the whole invocation is that of its largest run. With -j2 it is at
# most that of the two largest runs together. Each Yosys or
# OpenROAD run has its own address-space cap, set from its measured peak plus
# about 1 GB that slang and abc reserve without using, so that a runaway run
# dies. A run without its own cap gets SYNTH_MEM_KB or STA_MEM_KB. The mi_dep
# link run and its flatten for statistics need the largest cap, 10.5 GB.
SYNTH_MEM_KB_mi_dep           := 11010048
SYNTH_MEM_KB_mi_dep_span      := 1572864
SYNTH_MEM_KB_mi_dep_wb        := 4194304
SYNTH_MEM_KB_mi_dep_csum      := 6291456
SYNTH_MEM_KB_mi_dep_csum_tree := 1572864
SYNTH_MEM_KB_mi_prs           := 6291456
SYNTH_MEM_KB_mi_prs_step      := 2621440
SYNTH_MEM_KB_mi_prs_extract   := 2621440
SYNTH_MEM_KB_mi_stage         := 3145728
SYNTH_MEM_KB_mi_top           := 3145728
SYNTH_MEM_KB_mi_fw            := 2621440
SYNTH_MEM_KB_mi_rpt           := 2097152
SYNTH_MEM_KB_mi_tmd           := 1572864
SYNTH_MEM_KB_mi_csr           := 1572864
SYNTH_MEM_KB_mi_rx            := 1572864

STA_MEM_KB_mi_dep   := 9437184
STA_MEM_KB_mi_prs   := 6815744
STA_MEM_KB_mi_stage := 3145728
STA_MEM_KB_mi_top   := 3145728
STA_MEM_KB_mi_fw    := 2097152
STA_MEM_KB_mi_rpt   := 2097152
STA_MEM_KB_mi_tmd   := 1572864
STA_MEM_KB_mi_csr   := 1572864
STA_MEM_KB_mi_rx    := 1572864

synth_cap      = $(or $(SYNTH_MEM_KB_$(1)),$(SYNTH_MEM_KB))
sta_cap        = $(or $(STA_MEM_KB_$(1)),$(STA_MEM_KB))

synth_run      = /usr/bin/time -v -o $(2) prlimit --as=$$(( $(1) * 1024 ))

# The last commit of the RTL and synthesis script that a netlist was built
# from, marked dirty when either had changes not committed
rtl_commit     = { git log -1 --format=%h -- rtl syn/synth/synth.tcl; \
                   git status --porcelain -- rtl syn/synth/synth.tcl | grep -q . && echo dirty || echo clean; } \
                 | paste -sd ' '

export SYNTH_FILE_LIST  := $(TOP_LIST)
export SYNTH_CELL_LIBS  := $(SYNTH_LIBS)
export SYNTH_DFF_LIB
export SYNTH_MACRO_LIBS := $(MACRO_LIBS)
export SYNTH_ADDER_MAP  := $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
export SYNTH_PERIOD_PS  := 2778
export SYNTH_SDC        := syn/synth/constraints.sdc

# Every netlist is named here, so make does not take a part of a part for an
# intermediate file, which the one pattern rule could not build twice in a chain
SYNTH_NAMED    := $(foreach unit,$(SYNTH_UNITS),$(unit) $(SYNTH_PARTS_$(unit)) \
                  $(foreach part,$(SYNTH_PARTS_$(unit)),$(SYNTH_PARTS_$(part))))

.PHONY: synth
.SECONDARY: $(foreach unit,$(sort $(SYNTH_NAMED)),$(SYNTH_DIR)/$(unit)/netlist.v)
.SECONDEXPANSION:
synth: $(addprefix $(SYNTH_DIR)/,$(addsuffix /timing.txt,$(SYNTH_UNITS)))
	$(PYTHON) syn/synth/report.py $(SYNTH_DIR) $(SYNTH_UNITS)

# abc reads plain Liberty, so the compressed cell libraries are unpacked first
$(SYNTH_DIR)/lib/%.lib: $(ASAP7_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gzip -dc $< > $@

# The top links the glue with the unit models in OpenROAD only, not here. A
# run can fail after its netlist is written (in the flatten for statistics),
# so the netlist is removed on failure.
$(SYNTH_DIR)/%/netlist.v: $(SYNTH_DEPS) $$(if $$(filter mi_top,$$*),,$$(call synth_parts,$$*))
	@test -n "$(MACRO_LIBS)" || { echo "ERROR: no macro Liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(@D)
	SYNTH_UNIT=$* SYNTH_OUT=$(@D) \
	  SYNTH_BLACK_BOXES="$(SYNTH_PARTS_$*)" \
	  SYNTH_PART_NETLISTS="$(if $(filter mi_top,$*),,$(call synth_parts,$*))" \
	  SYNTH_PARAMS="$(SYNTH_PARAMS_$*)"; \
	  export SYNTH_UNIT SYNTH_OUT SYNTH_BLACK_BOXES SYNTH_PART_NETLISTS SYNTH_PARAMS; \
	  $(call synth_run,$(call synth_cap,$*),$(@D)/time.txt) \
	  $(YOSYS) -q -l $(@D)/synth.log -c syn/synth/synth.tcl || { rm -f $@; exit 1; }
	$(rtl_commit) > $(@D)/rtl_commit.txt

# Each unit run writes a timing model of its boundary, which the top run
# links in place of the unit
$(SYNTH_DIR)/%/timing.txt: $(SYNTH_DIR)/%/netlist.v $(SYNTH_SDC) syn/synth/sta.tcl \
    $$(if $$(filter mi_top,$$*),syn/synth/boundary.tcl $$(foreach box,$$(SYNTH_BOXES),$$(SYNTH_DIR)/$$(box)/timing.txt))
	SYNTH_UNIT=$* SYNTH_OUT=$(@D) \
	  SYNTH_MODELS="$(if $(filter mi_top,$*),$(foreach box,$(SYNTH_BOXES),$(SYNTH_DIR)/$(box)/model.lib))"; \
	  export SYNTH_UNIT SYNTH_OUT SYNTH_MODELS; \
	  $(call synth_run,$(call sta_cap,$*),$(@D)/sta_time.txt) \
	  $(OPENROAD) -no_init -exit syn/synth/sta.tcl > $(@D)/sta.log

# -----------------------------------------------------------------------------
# Reduced configuration
# -----------------------------------------------------------------------------
# The reduced build (MI_REDUCED) is synthesized the same way into its own
# folder, for the gate-level check of the reduced top and for the cell counts
# that plan its layouts. These netlists depend on the RTL only, so an edit of
# a testbench or of this file does not start them again.
#
# The designs of SYNTH_REDUCED_CONCAT are not linked in Yosys but by
# concatenating their own netlist with those of their parts into linked.v.
# Reading the part netlists back passed the memory cap for mi_dep when
# mi_dep_csum alone was about 560,000 cells, and its parts are still about
# 470,000. The cell count of such a design is its own count with each box
# replaced by the count of its part.
SYNTH_REDUCED_DIR    := $(BUILD)/synth_reduced
SYNTH_REDUCED_MEM_KB ?= 4718592
SYNTH_REDUCED_DEPS   := $(shell find rtl -type f \( -name '*.sv' -o -name '*.f' \))
SYNTH_REDUCED_UNITS  := $(SYNTH_BOXES) mi_top
SYNTH_REDUCED_CONCAT := mi_dep mi_top

synth_reduced_parts   = $(foreach part,$(SYNTH_PARTS_$(1)),$(SYNTH_REDUCED_DIR)/$(part)/netlist.v)
synth_reduced_file    = $(SYNTH_REDUCED_DIR)/$(1)/$(if $(filter $(1),$(SYNTH_REDUCED_CONCAT)),linked,netlist).v
synth_reduced_linked  = $(foreach part,$(SYNTH_PARTS_$(1)),$(call synth_reduced_file,$(part)))
synth_reduced_netlist = $(SYNTH_REDUCED_DIR)/mi_top/linked.v

.PHONY: synth-reduced
.SECONDARY: $(foreach unit,$(sort $(SYNTH_NAMED)),$(SYNTH_REDUCED_DIR)/$(unit)/netlist.v)
synth-reduced: $(synth_reduced_netlist)
	$(PYTHON) syn/synth/cell_count.py $(SYNTH_REDUCED_DIR) $(SYNTH_REDUCED_UNITS)

$(SYNTH_REDUCED_DIR)/%/netlist.v: $(SYNTH_REDUCED_DEPS) $(SYNTH_LIBS) syn/synth/synth.tcl \
    $$(if $$(filter $(SYNTH_REDUCED_CONCAT),$$*),,$$(call synth_reduced_parts,$$*))
	@test -n "$(MACRO_LIBS)" || { echo "ERROR: no macro Liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(@D)
	SYNTH_UNIT=$* SYNTH_OUT=$(@D) SYNTH_DEFINES=MI_REDUCED \
	  SYNTH_BLACK_BOXES="$(SYNTH_PARTS_$*)" \
	  SYNTH_PART_NETLISTS="$(if $(filter $(SYNTH_REDUCED_CONCAT),$*),,$(call synth_reduced_parts,$*))" \
	  SYNTH_PARAMS="$(SYNTH_PARAMS_$*)" \
	  /usr/bin/time -v -o $(@D)/time.txt prlimit --as=$$(( $(SYNTH_REDUCED_MEM_KB) * 1024 )) \
	  $(YOSYS) -q -l $(@D)/synth.log -c syn/synth/synth.tcl

$(foreach design,$(SYNTH_REDUCED_CONCAT),$(SYNTH_REDUCED_DIR)/$(design)/linked.v): \
    $(SYNTH_REDUCED_DIR)/%/linked.v: $(SYNTH_REDUCED_DIR)/%/netlist.v $$(call synth_reduced_linked,$$*)
	cat $^ > $@

# =============================================================================
# Formal
# =============================================================================
# Each proof target lives in the build.mk of its unit.
.PHONY: formal
formal: formal-dep formal-sal formal-fifo formal-csum formal-fw formal-credit

# =============================================================================
# Mutants
# =============================================================================
# Each row of dv/mutants/mutants.tsv is applied to a copy of the tree and run
# against its test, which must fail.
# CI adds MUTANT_FLAGS to let each row wait for the test run's build of its
# testbench.
MUTANT_FLAGS ?=

.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutate.py run --jobs $(JOBS) --build-root $(BUILD)/mutants $(MUTANT_FLAGS)

# =============================================================================
# Layout and gate-level checks
# =============================================================================
# make pnr runs the stock OpenROAD flow on each design of PNR_DESIGNS in the
# reduced configuration, from syn/pnr/config.mk and syn/pnr/constraint.sdc.
# check_pnr.py then requires every net routed, no router DRC violation and no
# negative setup or hold slack at the WC and BC corners. It runs outside CI.
# The flow is run under an address-space limit so that a runaway run dies.
#
# One layout routes about 60,000 cells on an 8-core machine with 24 GB.
# mi_csr, mi_rx, mi_tmd and mi_fw are laid out whole, and mi_stage and mi_rpt
# around their largest parts (below). mi_prs and mi_dep, whose 1,024-bit
# crossbars keep them far past that size, are not laid out, and their timing
# rests on make synth at full size.
PNR_DESIGNS ?= mi_csr mi_rx mi_tmd mi_fw

# mi_stage and mi_rpt are laid out in the flow's hierarchical mode, from the
# blocks that config.mk lists for them under MI_HIER. The flow lays out every
# block as its own design and writes its abstract, and then lays out the unit
# around the block macros. All runs of a unit share one WORK_HOME. Each block
# layout and the unit are checked at the end, so that one run reports on all.
PNR_HIER_UNITS := mi_stage mi_rpt
pnr_hier_dir    = $(PNR_DIR)/hier_$(1)
pnr_hier_flow   = $(call pnr_flow,$(1)) MI_HIER=1 WORK_HOME=$(call pnr_hier_dir,$(1)) \
                  NUM_CORES=$(PNR_CORES)
pnr_hier_blocks = $(shell sed -n 's/^MI_BLOCKS_$(1) *= *//p' syn/pnr/config.mk)
PNR_DIR     := $(abspath $(BUILD))/pnr
PNR_CORES   ?= 3
PNR_MEMORY  ?= 10000000000

# Address-space cap of one layout run. Detailed routing of mi_rx peaked at
# 14.1 GB and died under the default cap, and that of mi_tmd reached 10.9 GB
# with the default cap as its limit. mi_fw gets the largest cap, at which its
# detailed routing stopped with two, four and six threads (Implementation,
# section 3.2). The cap of a hierarchical unit holds for each of its
# block runs and its own, and mi_em (42,786 cells) is near mi_tmd in size.
PNR_MEMORY_mi_rx ?= 18000000000
PNR_MEMORY_mi_tmd ?= 16000000000
PNR_MEMORY_mi_fw ?= 18000000000
PNR_MEMORY_mi_stage ?= 18000000000
PNR_MEMORY_mi_rpt ?= 18000000000
pnr_memory        = $(or $(PNR_MEMORY_$(1)),$(PNR_MEMORY))

# The flow on design $(1) of syn/pnr/config.mk, under the cap of that design
pnr_flow          = prlimit --as=$(call pnr_memory,$(1)) $(MAKE) -C $(FLOW_HOME) \
                    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$(1)

# make gate runs checks on the synthesized netlist that the flow wrote, for
# each design of GATE_DESIGNS, and on the reduced top, whole and with one
# unit of GATE_UNITS at a time as its netlist. The Icarus testbench
# releases reset from unknown state and requires every control output known.
# The unit testbench runs its listed tests on the
# netlist in place of the RTL, through a wrapper in dv/gate that delays the
# netlist outputs past the clock edge. The mi_csr netlist is also compared
# with the RTL cycle by cycle under random inputs, run with the assertions
# off because the random inputs break the AXI4-Lite rules. Verilator builds
# take their flops from dv/gate/gate_cells.sv in place of the platform's
# table models, which race in Verilator.
STDCELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_CELLS     := $(foreach model,$(STDCELL_MODELS),$(if $(findstring _SEQ_,$(model)),,$(model))) \
                  dv/gate/gate_cells.sv
GATE_FLAGS     := --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
                  --x-initial unique -j $(JOBS) +define+MI_REDUCED -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
GATE_DESIGNS   := mi_csr mi_tmd
GATE_UNITS     := mi_csr mi_rx mi_tmd mi_fw mi_stage mi_rpt mi_prs mi_dep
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

# The reduced top is too large to lay out whole, and the flow's synthesis of
# it does not finish in Yosys's coarse optimization, so make gate always takes
# the netlist of the project's own synthesis by units (make synth-reduced),
# never the flow's. Its RAM macros run on the project's models. The top-level
# testbench runs top_smoke_reduced on it against the reference model built for
# the reduced sizes, without the bit-flip paths, which name RTL instances.
# Verilator takes at most 40,000 tokens on a line, so the long concatenations
# of the netlist are broken at their commas.
#
# The netlist has about 1.6 million cells. On unit netlists Icarus took about
# 10 KB a cell to compile and Verilator about 17 KB a cell to verilate, so
# the units are verilated as hierarchical blocks (dv/gate/gate_mi_top.vlt)
# rather than flat. Even so, Verilator's first run holds about 14 GB after its
# read of the whole netlist while every block run reads it again, so the
# build needs more than the 18 GB that a run may take here (Implementation,
# section 5.4).
GATE_TOP_NETLIST := $(synth_reduced_netlist)
GATE_TOP_MODELS  := $(MACRO_MODELS)
GATE_TOP_TESTS   := top_smoke_reduced
GATE_TOP_DIR     := $(BUILD)/gate_test_mi_top

# Every tool run of a gate-level target on the top is held under the cap of
# its netlist unit and fails plainly past it, so that a runaway run dies. A
# unit without its own cap gets GATE_TOP_MEM_KB. The caps were set about 2 GB
# above an estimate from 17 KB a cell in Verilator and 10 KB a cell in
# Icarus, and Implementation, section 5.2 gives them with the needs measured
# since.
GATE_TOP_MEM_KB    ?= 4718592
GATE_MEM_KB_mi_prs := 6815744
GATE_MEM_KB_mi_dep := 15728640
GATE_MEM_KB_mi_top := 17825792
gate_cap            = $(or $(GATE_MEM_KB_$(1)),$(GATE_TOP_MEM_KB))
gate_top_limit      = prlimit --as=$$(( $(call gate_cap,$(1)) * 1024 ))

# Netlist $(2) with module $(1) renamed $(1)_netlist and its long lines broken
# at their commas
gate_rename       = awk -v unit=$(1) '{ sub("^module " unit "\\(", "module " unit "_netlist(") } \
                    length > 10000 { gsub(/ , /, " ,\n") } { print }' $(2)

# Runs the tests $(3) on the testbench of folder $(1) for target $(2), each
# under the cap of unit $(4), with its time and peak memory in <test>.time.
# Every test runs, and the target fails after the last if any failed.
gate_top_run = failed=; \
	for test in $(3); do \
	  log=$(1)/$$test.log; \
	  status=0; \
	  $(call gate_top_limit,$(4)) /usr/bin/time -v -o $(1)/$$test.time $(1)/Vtb +verilator+rand+reset+2 \
	    +OUT_DIR=$(1) $$(awk -v name=$$test \
	    '$$1 == name { for (i = 3; i <= NF; i++) printf "%s ", $$i }' dv/tests.txt) \
	    > $$log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || grep -qE 'ERROR|FATAL|%Error|%Fatal' $$log \
	      || ! grep -q '^ *TEST PASSED *$$' $$log; then \
	    echo "$(2): $$test FAIL, see $$log"; failed="$$failed $$test"; \
	  else \
	    echo "$(2): $$test PASS"; \
	  fi; \
	done; \
	test -z "$$failed" || { echo "$(2): failed:$$failed"; exit 1; }

GATE_COMPARE_DESIGNS := $(filter mi_csr,$(GATE_DESIGNS))
GATE_COMPARE_SEED    ?= 11
GATE_COMPARE_CYCLES  ?= 200000

.PHONY: pnr gate gate-compare-mi_csr gate-reset-mi_top gate-test-mi_top
pnr: $(addprefix pnr-,$(PNR_DESIGNS)) $(addprefix pnr-hier-,$(PNR_HIER_UNITS))
gate: $(addprefix gate-reset-,$(GATE_DESIGNS)) $(addprefix gate-test-,$(GATE_DESIGNS)) \
      $(addprefix gate-compare-,$(GATE_COMPARE_DESIGNS)) gate-reset-mi_top gate-test-mi_top \
      $(addprefix gate-unit-reset-,$(GATE_UNITS)) $(addprefix gate-unit-,$(GATE_UNITS))

gate-reset-mi_top: $(GATE_TOP_NETLIST)
	@mkdir -p $(BUILD)/gate_reset_mi_top
	rm -f $(BUILD)/gate_reset_mi_top/tb.vvp
	$(call gate_top_limit,mi_top) iverilog -g2012 -DMI_REDUCED -DMI_GATE_MI_TOP \
	  -o $(BUILD)/gate_reset_mi_top/tb.vvp rtl/mi_pkg.sv $(GATE_TOP_MODELS) dv/gate/tb_gate_reset.sv \
	  $(GATE_TOP_NETLIST) $(STDCELL_MODELS) 2>&1 | { grep -v "sorry: ifnone" || true; }
	$(call gate_top_limit,mi_top) vvp -n $(BUILD)/gate_reset_mi_top/tb.vvp | tee $(BUILD)/gate_reset_mi_top/run.log
	grep -q '^PASS:' $(BUILD)/gate_reset_mi_top/run.log

gate-test-mi_top: $(GATE_TOP_NETLIST)
	@mkdir -p $(GATE_TOP_DIR)
	$(call gate_rename,mi_top,$(GATE_TOP_NETLIST)) > $(GATE_TOP_DIR)/netlist.v
	$(call gate_top_limit,mi_top) $(VERILATOR) --binary $(GATE_FLAGS) $(tb_FLAGS) -CFLAGS -DMI_REDUCED \
	  --hierarchical --top-module tb_top -Mdir $(GATE_TOP_DIR) -o Vtb dv/gate/gate_mi_top.vlt \
	  $(GATE_TOP_DIR)/netlist.v $(GATE_CELLS) \
	  $(GATE_TOP_MODELS) rtl/mi_pkg.sv dv/gate/gate_mi_top.sv dv/unit/common/mi_secded_ref_pkg.sv \
	  dv/tb/tb_pkg.sv dv/tb/tb_top.sv dv/tb/tb_pcap.c dv/tb/tb_prog.c $(TB_MODEL_C)
	@$(call gate_top_run,$(GATE_TOP_DIR),gate-test-mi_top,$(GATE_TOP_TESTS),mi_top)

# The Verilator build of the whole reduced top does not fit in memory here,
# so gate-unit-<unit> runs the tests of GATE_UNIT_TESTS_<unit> on the
# reduced top with one unit as its netlist of make synth-reduced and the
# others as RTL. The netlist
# module is renamed <unit>_netlist and takes the place of the unit's own RTL
# file, through the wrapper dv/gate/gate_<unit>.sv, which delays its outputs
# as for the unit tests. Its RAM macros run on the project's models. A unit
# built by parts (mi_prs, mi_dep) is taken with its parts linked, and its
# parts keep the names of their RTL modules, so the files of the parts and
# of their own parts are left out of the RTL list as well. The mi_prs netlist
# holds its parts, and that of mi_dep is linked.v (SYNTH_REDUCED_CONCAT). The
# testbench leaves out only the bit-flip paths into that unit
# (TB_GATE_<unit>), and the test compares with the same reference model as
# on the RTL. The build and each run are held under the cap of the unit
# (gate_cap), with time and peak memory in build.time and <test>.time.
#
# Each list is top_smoke_reduced and the reduced tests that reach the unit's
# own function. A test that flips bits in the RAMs of the netlist unit is left
# out, because the flip has no path into a netlist: the walk marker of the
# scrub tests and the exact-match flips are in mi_stage, and the flow-record
# flips in mi_fw. top_fill_reduced reads the used count of the report FIFO
# inside mi_rpt, so it is left out for mi_rpt.
#
# The testbench has no path into mi_prs or mi_dep, so no test is left out for
# them. Their lists hold short tests, because the mi_dep netlist simulates
# slowly. For mi_prs they are the rewrites of the parse program around the
# shim and telemetry header (instance reuse, parse lengths, a match on the
# Ethernet type). For mi_dep they are the insertion at the block under five
# parse programs, and frames of 16,256 to 17,000 bytes and IP lengths past
# 16,383.
GATE_UNIT_TESTS_mi_csr   := top_smoke_reduced top_stage_map_reduced top_fw_scrub_frames_reduced \
                            top_ecc_em_scrub_reduced
GATE_UNIT_TESTS_mi_rx    := top_smoke_reduced top_fw_ageing_reduced top_fill_reduced
GATE_UNIT_TESTS_mi_tmd   := top_smoke_reduced top_fw_ageing_reduced top_fw_scrub_frames_reduced \
                            top_fw_word_errors_reduced
GATE_UNIT_TESTS_mi_fw    := top_smoke_reduced top_fw_ageing_reduced top_fill_reduced
GATE_UNIT_TESTS_mi_stage := top_smoke_reduced top_stage_map_reduced top_fw_word_errors_reduced \
                            top_fw_word_race_reduced top_fill_reduced
GATE_UNIT_TESTS_mi_rpt   := top_smoke_reduced top_fw_ageing_reduced top_fw_scrub_frames_reduced \
                            top_fw_word_errors_reduced top_fw_word_race_reduced
GATE_UNIT_TESTS_mi_prs   := top_smoke_reduced top_shim_reuse_reduced top_shim_length_reduced \
                            top_shim_unknown_reduced
GATE_UNIT_TESTS_mi_dep   := top_smoke_reduced top_shim_length_reduced top_oversize_reduced

# Unit $(1) and its parts, down through the parts of parts
gate_unit_modules = $(1) $(foreach part,$(SYNTH_PARTS_$(1)),$(call gate_unit_modules,$(part)))

# rtl/mi_top.f with its nested lists expanded, less the files of unit $(1)
# and its parts
gate_unit_list = awk -v units="$(strip $(call gate_unit_modules,$(1)))" 'function expand(list, line) { \
	  while ((getline line < list) > 0) { \
	    if (line ~ /^-f /) expand(substr(line, 4)); \
	    else if (line !~ /^(\/\/|$$)/ && line !~ ("/(" units ")\\.sv$$")) print line; } \
	  close(list) } BEGIN { gsub(/ /, "|", units); expand("$(TOP_LIST)") }'

.PHONY: $(addprefix gate-unit-,$(GATE_UNITS))
$(addprefix gate-unit-,$(GATE_UNITS)): gate-unit-%: $$(call synth_reduced_file,$$*)
	@mkdir -p $(BUILD)/gate_unit_$*
	$(call gate_rename,$*,$<) > $(BUILD)/gate_unit_$*/netlist.v
	$(call gate_unit_list,$*) > $(BUILD)/gate_unit_$*/rtl.f
	$(call gate_top_limit,$*) /usr/bin/time -v -o $(BUILD)/gate_unit_$*/build.time \
	  $(VERILATOR) --binary $(GATE_FLAGS) $(tb_reduced_FLAGS) +define+TB_GATE_$(shell echo $* | tr a-z A-Z) \
	  --top-module $(tb_reduced_TOP) -Mdir $(BUILD)/gate_unit_$* -o Vtb \
	  $(BUILD)/gate_unit_$*/netlist.v $(GATE_CELLS) $(GATE_TOP_MODELS) \
	  $(subst -f $(TOP_LIST),-f $(BUILD)/gate_unit_$*/rtl.f dv/gate/gate_$*.sv,$(tb_reduced_SOURCES))
	@$(call gate_top_run,$(BUILD)/gate_unit_$*,gate-unit-$*,$(GATE_UNIT_TESTS_$*),$*)

# Icarus does not read the RTL (concurrent assertions, packed array
# parameters), so for the reset check the other units are the RTL as
# elaborated by Yosys (read_slang and proc, with no optimization or mapping),
# and the unit netlist, with its parts linked as above, keeps its own name in
# place of the boxed unit. The body of the box is not elaborated, so none of
# its parts are in the elaborated RTL. slang leaves every parameter of the
# instance on the box, which the netlist does not have, so they are cut from
# the instance as in synthesis (mi_stage is synthesized with STAGE 0, the one
# stage of the reduced top).
# tb_gate_reset.sv then takes the whole top from unknown state through reset
# as for the top netlist.
.PHONY: $(addprefix gate-unit-reset-,$(GATE_UNITS))
$(addprefix gate-unit-reset-,$(GATE_UNITS)): gate-unit-reset-%: $$(call synth_reduced_file,$$*)
	@mkdir -p $(BUILD)/gate_unit_reset_$*
	rm -f $(BUILD)/gate_unit_reset_$*/tb.vvp
	$(call gate_top_limit,$*) /usr/bin/time -v -o $(BUILD)/gate_unit_reset_$*/elab.time \
	  $(YOSYS) -q -l $(BUILD)/gate_unit_reset_$*/elab.log -p "read_slang --ignore-assertions \
	  -D MI_REDUCED -f $(TOP_LIST) --top mi_top --blackboxed-module $*; \
	  proc; bwmuxmap; opt_clean; write_verilog -noattr $(BUILD)/gate_unit_reset_$*/rtl_params.v"
	awk -v unit=$* '$$0 == "  " unit " #(" { skip = 1; next } \
	  skip && /^  \) / { sub(/^  \) /, "  " unit " "); skip = 0 } !skip' \
	  $(BUILD)/gate_unit_reset_$*/rtl_params.v > $(BUILD)/gate_unit_reset_$*/rtl.v
	$(call gate_top_limit,$*) /usr/bin/time -v -o $(BUILD)/gate_unit_reset_$*/compile.time \
	  iverilog -g2012 -DMI_REDUCED -DMI_GATE_MI_TOP -o $(BUILD)/gate_unit_reset_$*/tb.vvp \
	  rtl/mi_pkg.sv $(GATE_TOP_MODELS) dv/gate/tb_gate_reset.sv $(BUILD)/gate_unit_reset_$*/rtl.v $< \
	  $(STDCELL_MODELS) 2>&1 | { grep -v "sorry: ifnone" || true; }
	$(call gate_top_limit,$*) /usr/bin/time -v -o $(BUILD)/gate_unit_reset_$*/run.time \
	  vvp -n $(BUILD)/gate_unit_reset_$*/tb.vvp | tee $(BUILD)/gate_unit_reset_$*/run.log
	grep -q '^PASS:' $(BUILD)/gate_unit_reset_$*/run.log

gate-compare-mi_csr:
	@test -f $(call gate_netlist,mi_csr) || { echo "ERROR: no netlist, run make pnr-mi_csr"; exit 1; }
	@mkdir -p $(BUILD)/gate_compare_mi_csr
	sed 's/^module mi_csr(/module mi_csr_netlist(/' $(call gate_netlist,mi_csr) \
	  > $(BUILD)/gate_compare_mi_csr/netlist.v
	$(VERILATOR) --binary $(GATE_FLAGS) --top-module tb_gate_compare_csr \
	  -Mdir $(BUILD)/gate_compare_mi_csr -o Vtb $(BUILD)/gate_compare_mi_csr/netlist.v \
	  $(GATE_CELLS) rtl/mi_pkg.sv -f rtl/csr/csr.f dv/gate/tb_gate_compare_csr.sv
	$(BUILD)/gate_compare_mi_csr/Vtb +verilator+rand+reset+2 +verilator+seed+$(GATE_COMPARE_SEED) \
	  +verilator+noassert +cycles=$(GATE_COMPARE_CYCLES) > $(BUILD)/gate_compare_mi_csr/run.log 2>&1 \
	  || { tail -n 30 $(BUILD)/gate_compare_mi_csr/run.log; exit 1; }
	@tail -n 2 $(BUILD)/gate_compare_mi_csr/run.log
	@grep -q '^TEST PASSED$$' $(BUILD)/gate_compare_mi_csr/run.log

# The flow-record read of mi_fw and the register read of mi_sal select across
# the rows of their register-file tiles (640 and 256 at full size), so their
# timing depends on wire delay. Each design of PNR_PLACE_FULL is taken at full
# size through the flow's floorplan and placement, with the tiles placed on a
# grid by syn/pnr/macro_grid.tcl (config.mk). place_timing.tcl then gives the
# worst setup paths at WC with parasitics estimated from the placement, after
# global placement (on nets that the resizer has not yet buffered) and after
# detailed placement, and the worst path through each pin pattern of
# PNR_READ_<design>: the row register of the read select and the tile outputs.
PNR_PLACE_FULL  := mi_fw mi_sal
PNR_READ_mi_fw  := *u_tiles.rd_row_r*/Q *u_macro/rdata_out*
PNR_READ_mi_sal := *u_tiles.rd_row_r*/Q *u_macro/rdata_out*
pnr_full_flow    = $(call pnr_flow,$(1)) MI_SIZE=full WORK_HOME=$(PNR_DIR)/$(1)_full

define pnr_place_full
.PHONY: pnr-place-full-$(1)
pnr-place-full-$(1):
	$(call pnr_full_flow,$(1)) NUM_CORES=$(PNR_CORES) place
	for stage in 3_3_place_gp 3_place; do \
	  PLACE_ODB=$$$$stage.odb PLACE_THROUGH='$(PNR_READ_$(1))' $(call pnr_full_flow,$(1)) \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr/place_timing.tcl RUN_LOG_NAME_STEM=place_timing_$$$$stage run || exit 1; \
	done
	grep -h '^place_timing:\|^worst slack' $(PNR_DIR)/$(1)_full/logs/asap7/$(1)/base/place_timing_*.log
endef

define pnr_design
.PHONY: pnr-$(1)
pnr-$(1):
	$(call pnr_flow,$(1)) WORK_HOME=$(PNR_DIR)/$(1) NUM_CORES=$(PNR_CORES) finish
	$(PYTHON) syn/pnr/check_pnr.py --work $(PNR_DIR)/$(1) --design $(1)
endef

define pnr_hier
.PHONY: pnr-hier-$(1)
pnr-hier-$(1):
	@test -n "$(call pnr_hier_blocks,$(1))" || { echo "ERROR: no MI_BLOCKS_$(1) in config.mk"; exit 1; }
	$(call pnr_hier_flow,$(1)) build_macros
	$(call pnr_hier_flow,$(1)) finish
	status=0; \
	for design in $(addprefix $(1)_,$(call pnr_hier_blocks,$(1))) $(1); do \
	  $(PYTHON) syn/pnr/check_pnr.py --work $(call pnr_hier_dir,$(1)) --design $$$$design || status=1; \
	done; \
	exit $$$$status
endef

# make pnr-budgets measures the block port budgets of syn/pnr/constraint.sdc
# and prints them as its dict rows. Each unit of PNR_HIER_UNITS is
# synthesized in the reduced configuration with its blocks as boxes, and
# each block as its own top with its parameters from config.mk.
# syn/pnr/budget.tcl writes the boundary models of every block at WC and BC
# and times the unit with them. Each run is held under SYNTH_REDUCED_MEM_KB.
BUDGET_DIR    := $(BUILD)/budget
budget_params  = $(shell sed -n 's/^MI_PARAMS_$(1) *= *//p' syn/pnr/config.mk | \
                   awk '{ for (i = 1; i < NF; i += 2) printf "%s=%s ", $$i, $$(i + 1) }')
budget_limit   = prlimit --as=$$(( $(SYNTH_REDUCED_MEM_KB) * 1024 ))
budget_synth   = mkdir -p $(@D); SYNTH_UNIT=$(1) SYNTH_OUT=$(@D) SYNTH_DEFINES=MI_REDUCED \
                   SYNTH_BLACK_BOXES="$(2)" SYNTH_PARAMS="$(3)" $(budget_limit) \
                   $(YOSYS) -q -l $(@D)/synth.log -c syn/synth/synth.tcl || { rm -f $@; exit 1; }
budget_time    = for corner in WC BC; do \
                   BUDGET_MODE=$(1) BUDGET_DESIGN=$(2) BUDGET_BLOCKS="$(3)" BUDGET_CORNER=$$corner \
                   BUDGET_OUT=$(@D) $(budget_limit) $(OPENROAD) -no_init -exit syn/pnr/budget.tcl \
                   > $(@D)/budget_$$corner.log 2>&1 || { tail -n 20 $(@D)/budget_$$corner.log; exit 1; }; \
                 done

define budget_block
$(BUDGET_DIR)/$(1)/$(2)/netlist.v: $(SYNTH_REDUCED_DEPS) $(SYNTH_LIBS) syn/synth/synth.tcl
	$$(call budget_synth,$(2),,$(call budget_params,$(1)_$(2)))

$(BUDGET_DIR)/$(1)/$(2)/through.txt: $(BUDGET_DIR)/$(1)/$(2)/netlist.v syn/pnr/budget.tcl $(SYNTH_SDC)
	$$(call budget_time,block,$(2),)
endef

define budget_unit
$(BUDGET_DIR)/$(1)/netlist.v: $(SYNTH_REDUCED_DEPS) $(SYNTH_LIBS) syn/synth/synth.tcl
	$$(call budget_synth,$(1),$(call pnr_hier_blocks,$(1)),)

$(BUDGET_DIR)/$(1)/budget.txt: $(BUDGET_DIR)/$(1)/netlist.v syn/pnr/budget.tcl $(SYNTH_SDC) \
    $(foreach block,$(call pnr_hier_blocks,$(1)),$(BUDGET_DIR)/$(1)/$(block)/through.txt)
	$$(call budget_time,unit,$(1),$(call pnr_hier_blocks,$(1)))

$(foreach block,$(call pnr_hier_blocks,$(1)),$(eval $(call budget_block,$(1),$(block))))
endef

$(foreach unit,$(PNR_HIER_UNITS),$(eval $(call budget_unit,$(unit))))

.PHONY: pnr-budgets
pnr-budgets: $(foreach unit,$(PNR_HIER_UNITS),$(BUDGET_DIR)/$(unit)/budget.txt)
	@for unit in $(PNR_HIER_UNITS); do \
	  cat $(BUDGET_DIR)/$$unit/slack.txt $(BUDGET_DIR)/$$unit/hold.txt $(BUDGET_DIR)/$$unit/budget_detail.txt $(BUDGET_DIR)/$$unit/budget.txt; \
	done

define gate_design
.PHONY: gate-reset-$(1) gate-test-$(1)
gate-reset-$(1):
	@test -f $(call gate_netlist,$(1)) || { echo "ERROR: no netlist, run make pnr-$(1)"; exit 1; }
	@mkdir -p $(BUILD)/gate_reset_$(1)
	iverilog -g2012 -DMI_REDUCED -DMI_GATE_$(shell echo $(1) | tr a-z A-Z) \
	  -o $(BUILD)/gate_reset_$(1)/tb.vvp rtl/mi_pkg.sv dv/gate/tb_gate_reset.sv \
	  $(call gate_netlist,$(1)) $(STDCELL_MODELS) 2>&1 | { grep -v "sorry: ifnone" || true; }
	vvp -n $(BUILD)/gate_reset_$(1)/tb.vvp | tee $(BUILD)/gate_reset_$(1)/run.log
	grep -q '^PASS:' $(BUILD)/gate_reset_$(1)/run.log

gate-test-$(1):
	@test -f $(call gate_netlist,$(1)) || { echo "ERROR: no netlist, run make pnr-$(1)"; exit 1; }
	@mkdir -p $(BUILD)/gate_test_$(1)
	sed 's/^module $(1)(/module $(1)_netlist(/' $(call gate_netlist,$(1)) > $(BUILD)/gate_test_$(1)/netlist.v
	$(VERILATOR) --binary $(GATE_FLAGS) --top-module $(GATE_TB_$(1)) -Mdir $(BUILD)/gate_test_$(1) \
	  -o Vtb $(BUILD)/gate_test_$(1)/netlist.v $(GATE_CELLS) $(GATE_SOURCES_$(1)) dv/gate/gate_$(1).sv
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
$(foreach unit,$(PNR_HIER_UNITS),$(eval $(call pnr_hier,$(unit))))
$(foreach design,$(PNR_PLACE_FULL),$(eval $(call pnr_place_full,$(design))))
$(foreach design,$(GATE_DESIGNS),$(eval $(call gate_design,$(design))))

# =============================================================================
# Housekeeping
# =============================================================================
.PHONY: clean
clean:
	rm -rf $(BUILD)
