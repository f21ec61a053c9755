SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
TOP := ery_pce_top
PYTHON ?= python3

# one job server for the whole run, so that the targets given together share its slots; -j on the command
# line sets another size
TEST_JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(TEST_JOBS)
endif

# CPU seconds of every finished child of the recipe line, sub-makes and their jobs included, into the shell
# variable cpu; times must run in the recipe's own shell, because a subshell starts from zero
define cpu_seconds
times > $${TMPDIR:-/tmp}/ery-times.$$$$; \
cpu=$$(awk 'END { split($$1, user, "m"); split($$2, kernel, "m"); \
  printf "%.0f", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' $${TMPDIR:-/tmp}/ery-times.$$$$); \
rm -f $${TMPDIR:-/tmp}/ery-times.$$$$
endef

# wall and CPU seconds of what the recipe line has run since $$start, and $(2) more CPU seconds if given
define took
$(cpu_seconds); echo "$(1) $$(( $$(date +%s) - start )) s, $$(( cpu $(if $(2),+ $(2)) )) s of CPU"
endef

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
# Verilator runs its optimizing passes even with --lint-only. The DFG peephole pass is one of them, and took
# two thirds of the lint's CPU time at both sizes.
VERILATOR_LINT_OPTIONS := -fno-dfg-peephole
SLANG_WAIVERS := rtl/ery_pce.slang

.PHONY: help lint elab test mutants model builder-full synth clean filelist

help:
	@echo "targets: lint elab test coverage formal mutants release-top model builder-full synth pnr pnr-equiv pnr-sta gls clean"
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

lint: filelist
	@start=$$(date +%s); $(MAKE) --no-print-directory $(LINT_RUNS); status=$$?; \
	$(call took,time: lint); exit $$status
	@echo "lint: clean at SIZE $(SIZES)"

$(filter lint-verilator-%,$(LINT_RUNS)): lint-verilator-%: filelist
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator, $(TOP) SIZE=$*"
	@start=$$(date +%s); $(VERILATOR) --lint-only -Wall $(VERILATOR_LINT_OPTIONS) --top-module $(TOP) -GSIZE=$* \
	  $(VERILATOR_WAIVERS) \
	  $(MACRO_MODELS:%=-v %) -F $(RTL_LIST) > $(LINT_DIR)/verilator-$*.log 2>&1; status=$$?; \
	[ $$status = 0 ] || cat $(LINT_DIR)/verilator-$*.log; $(call took,lint: verilator SIZE=$* took); exit $$status

$(filter lint-slang-%,$(LINT_RUNS)): lint-slang-%: filelist
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang, $(TOP) SIZE=$*"
	@start=$$(date +%s); $(SLANG) --top $(TOP) -G SIZE=$* -Wextra -Werror -f $(SLANG_WAIVERS) \
	  $(MACRO_MODELS:%=-v %) -F $(RTL_LIST) > $(LINT_DIR)/slang-$*.log 2>&1; status=$$?; \
	[ $$status = 0 ] || cat $(LINT_DIR)/slang-$*.log; $(call took,lint: slang SIZE=$* took); exit $$status

.PHONY: $(LINT_RUNS)

# mutants of every unit whose tests pass; each row runs on a copy of the repository, and the runs take
# their slots from the job server
MUTANT_SUITES := cmd_parse,cmd_fetch,cmd_cpl,leaf_stage,ram,stats,export,err_log,scrub,admit,top,update,protect,stats_top,overflow,read_back,ovf_mask_fifo,regs,top_full

# Given together with test, the mutants wait for it and take the baseline of a row that names a whole suite from
# its results where test ran that suite through suite-% on $(SIM), as the row does. The suites that test runs on the
# Verilator build get a baseline of their own, and run.py checks that a row ran the same way as its baseline.
MUTANT_REUSE := $(if $(filter test,$(MAKECMDGOALS)),$(filter-out $(SHARED_SUITES),$(TESTS)))

mutants: $(if $(MUTANT_REUSE),test)
	@mkdir -p $(BUILD)/mutants
	+@start=$$(date +%s); $(PYTHON) -m dv.mutants.run --suites $(MUTANT_SUITES) --build $(BUILD)/mutants \
	  --jobs $(TEST_JOBS) --seed $(SEED) \
	  $(if $(MUTANT_REUSE),--reuse $(SIM_DIR) --reuse-suites $(subst $(space),$(comma),$(strip $(MUTANT_REUSE)))) \
	  --results $(BUILD)/mutants/results.tsv; status=$$?; \
	$(call took,time: mutants); exit $$status

# murphi models, outside CI
model:
	$(MAKE) -C dv/murphi

# full-size forest builds of the Ethernet, tunnel and mixed sets, Python only
builder-full:
	@start=$$(date +%s); PYTHONPATH=$(CURDIR) $(PYTHON) -m dv.builder.full_size; status=$$?; \
	$(call took,time: builder-full); exit $$status

clean:
	rm -rf $(BUILD)
