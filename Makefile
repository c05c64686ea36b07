FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

BUILD := build
SIM_DIR := $(BUILD)/sim
CHECK_DIR := $(BUILD)/check
SYN_DIR := $(BUILD)/syn
SYN_TOP ?= cal_fce

# SOURCES
# Every file list in rtl/ is a shipped build. Elaboration covers the whole design once its
# list exists, and the wrappers on their own before that.
RTL_LISTS := $(wildcard rtl/*.f)
WRAPPERS := cal_sram_sp cal_regfile cal_rst_sync
ELAB_TOPS ?= $(if $(wildcard rtl/cal_fce.f),cal_fce,$(WRAPPERS))
MACRO_LIBS := $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)

# A list is linted with the module of its own name as top when that module exists. A unit
# list that leaves out the shared package and the wrappers gets them added, the wrappers as
# library files so that only the ones it instantiates are read.
top_of = $(basename $(notdir $(1)))
top_option = $(if $(wildcard rtl/$(call top_of,$(2)).sv),$(1) $(call top_of,$(2)),$(3))
unlisted = $(filter-out $(shell cat $(1)),$(wildcard $(2)))
lint_prelude = $(call unlisted,$(1),rtl/cal_pkg.sv) \
	$(addprefix -v ,$(call unlisted,$(1),$(addprefix rtl/,$(addsuffix .sv,$(WRAPPERS)))))
sources_of = $(if $(wildcard rtl/$(1).f),$(call lint_prelude,rtl/$(1).f) -f rtl/$(1).f,rtl/$(1).sv)

# SIMULATION
# dv/<tb>.f lists the testbench sources and names the top with --top-module.
SIM_BUILD_JOBS ?= $(JOBS)
SIM_FLAGS := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique

# Every generated file is a compile unit of its own, so that a mutant copy compiles again only
# the files that its change reaches. Generated functions are cut at 2,000 statements where
# Verilator can cut them, because gcc takes far longer on one large function than on the same
# code in pieces.
SIM_FLAGS += --output-groups 0 --output-split 8000 --output-split-cfuncs 2000

TEST_TIMEOUT ?= 900
TESTS ?=

# CHECKS
# A check prints one PASS or FAIL line and keeps its output in build/check/<name>.log.
define check
	@mkdir -p $(CHECK_DIR); \
	if $(2) > $(CHECK_DIR)/$(1).log 2>&1; then \
	  echo "PASS $(1)"; \
	else \
	  echo "FAIL $(1), log $(CHECK_DIR)/$(1).log"; \
	  touch $(CHECK_DIR)/$@.failed; \
	fi

endef

.PHONY: all lint test elab model synth pnr coverage clean FORCE

all: lint test elab

lint:
	@rm -f $(CHECK_DIR)/$@.failed
	$(foreach top,$(WRAPPERS),$(call check,lint-verilator-$(top),$(VERILATOR) --lint-only -Wall dv/lint/waivers.vlt rtl/$(top).sv --top-module $(top)))
	$(foreach top,$(WRAPPERS),$(call check,lint-slang-$(top),$(SLANG) -q -Werror --top $(top) rtl/$(top).sv))
	$(foreach list,$(RTL_LISTS),$(call check,lint-verilator-$(call top_of,$(list)),$(VERILATOR) --lint-only -Wall dv/lint/waivers.vlt $(call lint_prelude,$(list)) -f $(list) $(call top_option,--top-module,$(list),-Wno-MULTITOP)))
	$(foreach list,$(RTL_LISTS),$(call check,lint-slang-$(call top_of,$(list)),$(SLANG) -q -Werror $(call top_option,--top,$(list)) $(call lint_prelude,$(list)) -f $(list)))
	$(foreach list,$(RTL_LISTS),$(call check,lint-slang-synthesis-$(call top_of,$(list)),$(SLANG) -q -Werror -D SYNTHESIS --ignore-unknown-modules $(call top_option,--top,$(list)) $(call lint_prelude,$(list)) -f $(list)))
	@test ! -e $(CHECK_DIR)/$@.failed

test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(TESTS),--filter '$(TESTS)')

$(SIM_DIR)/%/sim: FORCE
	@rm -f $@
	@mkdir -p $(SIM_DIR)/$*
	$(VERILATOR) $(SIM_FLAGS) -j $(SIM_BUILD_JOBS) -MAKEFLAGS "-f $(abspath dv/sim_opt.mk)" \
	  -f dv/$*.f --Mdir $(SIM_DIR)/$* -o sim

# The memory macros are read from their Liberty views as black boxes, the same way as in synthesis.
elab:
	@rm -f $(CHECK_DIR)/$@.failed
	@test -n "$(MACRO_LIBS)" || { echo "FAIL elab, no macro libraries under $(PLATFORM_DIR)"; exit 1; }
	$(foreach top,$(ELAB_TOPS),$(call check,elab-$(top),ELAB_TOP=$(top) ELAB_SOURCES='$(call sources_of,$(top))' ELAB_LIBS='$(MACRO_LIBS)' ELAB_NETLIST=$(CHECK_DIR)/elab-$(top).il $(YOSYS) -c syn/elab.tcl))
	@grep -h "^ELAB " $(foreach top,$(ELAB_TOPS),$(CHECK_DIR)/elab-$(top).log) || true
	$(call check,elab-memories,FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/ram_check.py)
	@grep -h "^MEMORY " $(CHECK_DIR)/elab-memories.log || true
	@test ! -e $(CHECK_DIR)/$@.failed

model:
	@test -f dv/murphi/Makefile || { echo "FAIL model, dv/murphi/Makefile is missing"; exit 1; }
	$(MAKE) -C dv/murphi

# A unit without a file list of its own is synthesized from the list of the whole design.
SYN_LIST ?= $(if $(wildcard rtl/$(SYN_TOP).f),rtl/$(SYN_TOP).f,rtl/cal_fce.f)

synth:
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/synth.py --top $(SYN_TOP) --list $(SYN_LIST) --work $(SYN_DIR)

# The regression under line, branch, toggle and functional coverage, in its own build folder
COVERAGE_JOBS ?= 3
COVERAGE_FLAGS ?=

coverage:
	$(PYTHON) dv/scripts/run_coverage.py --jobs $(COVERAGE_JOBS) $(COVERAGE_FLAGS) \
	  $(if $(TESTS),--filter '$(TESTS)')

# Every unit is laid out on its own and then placed as a block of the top, in that order.
PNR_DESIGNS ?= cal_parser cal_hash cal_flow_cache cal_miss_tracker cal_rule_search cal_frag_table \
	cal_update_ctrl cal_result_arb cal_regs cal_fce
NUM_CORES ?=

pnr:
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/pnr.py --work $(BUILD)/pnr $(if $(NUM_CORES),--cores $(NUM_CORES)) $(PNR_DESIGNS)

clean:
	rm -rf $(BUILD)

include dv/mutants/Makefile.inc
include dv/formal/Makefile.inc
include dv/gls/Makefile.inc
