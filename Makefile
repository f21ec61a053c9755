SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
TOP := ery_pce_top
PYTHON ?= python3

# shipped builds: full size (0) and the reduced simulation and layout size (1)
SIZES := 0 1
SYNTH_SIZE := 0

RTL_LIST := rtl/ery_pce.f
RTL_FILES := $(addprefix $(dir $(RTL_LIST)),$(filter-out -% +%,$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(RTL_LIST))))
SDC := syn/ery_pce.sdc

# simulation models of the PDK's memory macros, which synthesis takes from their Liberty files
MACRO_MODELS := $(sort $(wildcard dv/sim_models/*.sv))
MACRO_NAMES := $(filter fakeram% fakeregfile%,$(basename $(notdir $(MACRO_MODELS))))

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_WAIVERS := rtl/ery_pce.vlt
SLANG_WAIVERS := rtl/ery_pce.slang

.PHONY: help lint elab test mutants model synth clean filelist

help:
	@echo "targets: lint elab test coverage formal mutants model synth pnr pnr-equiv gls clean"
	@echo "variables: SIM (the simulator for test), SEED, TESTS (a subset of the suites)"

# synthesis, elaboration checks and the default simulator
include tools/flow.mk

# cocotb suites
include dv/sim.mk

# line and branch coverage, and the Verilator builds that it shares with the test runs
include dv/coverage.mk

# proofs
include dv/formal/formal.mk

# every listed file exists and every RTL file is listed
filelist:
	@status=0; \
	for file in $(RTL_FILES); do \
	  [ -f "$$file" ] || { echo "filelist: $$file is in $(RTL_LIST) but missing"; status=1; }; \
	done; \
	for file in $(dir $(RTL_LIST))*.sv; do \
	  case " $(RTL_FILES) " in *" $$file "*) ;; *) echo "filelist: $$file is not in $(RTL_LIST)"; status=1;; esac; \
	done; \
	exit $$status

# lint
LINT_DIR := $(BUILD)/lint
LINT_RUNS := $(foreach size,$(SIZES),lint-verilator-$(size) lint-slang-$(size))

# the runs are independent, and the full-size Verilator run alone takes minutes
lint: filelist
	@$(MAKE) --no-print-directory -j $(words $(LINT_RUNS)) $(LINT_RUNS)
	@echo "lint: clean at SIZE $(SIZES)"

$(filter lint-verilator-%,$(LINT_RUNS)): lint-verilator-%: filelist
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator, $(TOP) SIZE=$*"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GSIZE=$* $(VERILATOR_WAIVERS) \
	  $(MACRO_MODELS:%=-v %) -F $(RTL_LIST) > $(LINT_DIR)/verilator-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator-$*.log; exit 1; }

$(filter lint-slang-%,$(LINT_RUNS)): lint-slang-%: filelist
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang, $(TOP) SIZE=$*"
	@$(SLANG) --top $(TOP) -G SIZE=$* -Wextra -Werror -f $(SLANG_WAIVERS) \
	  $(MACRO_MODELS:%=-v %) -F $(RTL_LIST) > $(LINT_DIR)/slang-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang-$*.log; exit 1; }

.PHONY: $(LINT_RUNS)

# mutants of every unit whose tests pass; each row runs on a copy of the repository
MUTANT_SUITES := cmd_parse,cmd_fetch,cmd_cpl,leaf_stage,ram,stats,export,err_log,scrub,admit,top,update,protect,stats_top,overflow,read_back,ovf_mask_fifo,regs

mutants:
	@mkdir -p $(BUILD)/mutants
	$(PYTHON) -m dv.mutants.run --suites $(MUTANT_SUITES) --build $(BUILD)/mutants --jobs $(TEST_JOBS) \
	  --results $(BUILD)/mutants/results.tsv

# murphi models, outside CI
model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)
