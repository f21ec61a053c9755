# line and branch coverage of rtl/ on Verilator, and the merged cover points of the top-level suites
# the full-size top is left out: its Verilator model takes far longer to compile than every other run
# together, and the reduced top runs the same RTL at smaller parameters
# overflow_full is left out too: its model took 877 s of CPU to build and 62 s to run, and it has no line
# or branch point that the overflow suite lacks or leaves unhit, so the figures are the same without it
COVERAGE_SKIPPED := $(FULL_SIZE_TOP_SUITES) overflow_full
COVERAGE_SUITES ?= $(filter-out $(COVERAGE_SKIPPED),$(SUITES))
COVERAGE_LINE_MIN ?= 90
COVERAGE_BRANCH_MIN ?= 90
COVERAGE_DIR := $(abspath $(BUILD))/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
VERILATOR_COVERAGE ?= verilator_coverage
VERILATOR_BUILD_DIR := $(abspath $(BUILD))/verilator
# -O1 in place of Verilator's -Os, which takes the C++ compiler far longer on the generated model of the top.
# -O0 compiles the reduced top in less than half the CPU time but runs its tests three times slower, and
# the twelve suites that share it cost more than its build.
VERILATOR_OPT_FAST ?= -O1
# every build compiles the same runtime files, so the C++ goes through a compiler cache kept in the build folder
VERILATOR_OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# one Verilator build per toplevel, parameters and start state, shared by every suite that names it
verilator_key = $($(1)_TOPLEVEL)$(subst =,,$(addprefix _,$($(1)_PARAMS)))$(if $($(1)_RANDOM_INIT),_random)
VERILATOR_KEYS := $(sort $(foreach suite,$(SUITES),$(call verilator_key,$(suite))))
COCOTB_LIB_DIR = $(eval COCOTB_LIB_DIR := $$(shell cocotb-config --lib-dir))$(COCOTB_LIB_DIR)
COCOTB_VERILATOR_MAIN = $(eval COCOTB_VERILATOR_MAIN := $$(shell cocotb-config --share)/lib/verilator/verilator.cpp)$(COCOTB_VERILATOR_MAIN)

# every build counts line and branch points, so the test runs on Verilator and coverage share it
# The DFG passes are off: on the reduced top they took 238 s of Verilator's CPU and doubled the C++ to
# compile (2,037 s against 864 s from an empty cache), for runs about 12 % faster.
VERILATOR_SIM_OPTIONS := --assert --timing -Wno-fatal --output-split-cfuncs 2000 --timescale 1ns/1ps \
  --coverage-line --output-groups 0 -fno-dfg dv/coverage/coverage.vlt

# only what the testbench reaches is public, because --public-flat-rw puts most of the model into the
# input-combinational region that is evaluated on every VPI write
VERILATOR_PUBLIC := dv/coverage/public.vlt

# $(1) key, $(2) a suite of it; the C++ build is a sub-make, so that its compiles take slots of the job server
define verilator_build_rule
$(VERILATOR_BUILD_DIR)/$(1)/Vtop: $(MACRO_MODELS) $(RTL_FILES) $($(2)_SOURCES) dv/coverage/coverage.vlt $(VERILATOR_PUBLIC) $(RTL_LIST)
	@mkdir -p $(VERILATOR_BUILD_DIR)/$(1)
	@echo "verilator: building $($(2)_TOPLEVEL) $($(2)_PARAMS), log in $(VERILATOR_BUILD_DIR)/$(1)/build.log"
	@start=$$$$(date +%s); $(VERILATOR) -cc --exe \
	  -Mdir $(VERILATOR_BUILD_DIR)/$(1) --top-module $($(2)_TOPLEVEL) --vpi $(VERILATOR_PUBLIC) --prefix Vtop -o Vtop \
	  -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIB_DIR) -L$$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $(VERILATOR_SIM_OPTIONS) $(addprefix -G,$($(2)_PARAMS)) $(if $($(2)_RANDOM_INIT),--x-initial unique) \
	  $(MACRO_MODELS) $(RTL_FILES) $($(2)_SOURCES) $$(COCOTB_VERILATOR_MAIN) \
	  > $(VERILATOR_BUILD_DIR)/$(1)/build.log 2>&1 \
	  && $$(MAKE) --no-print-directory -C $(VERILATOR_BUILD_DIR)/$(1) -f Vtop.mk OPT_FAST=$(VERILATOR_OPT_FAST) OBJCACHE=$(VERILATOR_OBJCACHE) \
	  >> $(VERILATOR_BUILD_DIR)/$(1)/build.log 2>&1; status=$$$$?; \
	[ $$$$status = 0 ] || { tail -30 $(VERILATOR_BUILD_DIR)/$(1)/build.log; rm -f $$@; }; \
	$$(call took,verilator: $($(2)_TOPLEVEL) $($(2)_PARAMS) built in); exit $$$$status
endef
$(foreach key,$(VERILATOR_KEYS),$(eval $(call verilator_build_rule,$(key),$(firstword $(foreach suite,$(SUITES),$(if $(filter $(key),$(call verilator_key,$(suite))),$(suite)))))))

# $(1) suite, $(2) its build folder; the coverage data and the cover points stay in the folder
define verilator_run
cd $(2) && rm -f coverage.dat cover_points.yml && env $(call cocotb_env,$(1),$(2)) \
  $(VERILATOR_BUILD_DIR)/$(call verilator_key,$(1))/Vtop +verilator+coverage+file+$(2)/coverage.dat \
  $(if $($(1)_RANDOM_INIT),+verilator+rand+reset+2 +verilator+seed+$(SEED)) > sim.log 2>&1; \
  echo $$? > rc
endef

# Given with test, coverage leaves the shared suites to it and waits for their data before the report.
COVERAGE_FROM_TEST := $(if $(filter test,$(MAKECMDGOALS)),$(filter $(SHARED_SUITES),$(TESTS)))
COVERAGE_RUNS := $(addprefix coverage-,$(sort $(COVERAGE_SUITES) $(SHARED_SUITES)))
COVERAGE_TIMES := $(COVERAGE_DIR)/runs.times

# The runs' start, CPU and exit code are kept for the report, whose time line counts them. A failed build
# fails the report, so that the line is still printed.
coverage-runs: filelist
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_TIMES)
	@start=$$(date +%s); $(MAKE) --no-print-directory $(addprefix coverage-,$(filter-out $(COVERAGE_FROM_TEST),$(COVERAGE_SUITES))); \
	status=$$?; $(cpu_seconds); echo "$$start $$cpu $$status" > $(COVERAGE_TIMES)

coverage: coverage-runs $(if $(COVERAGE_FROM_TEST),test)
	@rm -rf $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/holes.txt
	@read start runs_cpu runs_status < $(COVERAGE_TIMES) || { echo "coverage: $(COVERAGE_TIMES) is missing"; exit 1; }; \
	{ [ "$$runs_status" = 0 ] || { echo "coverage: a build or run failed"; false; }; } \
	  && $(PYTHON) -m dv.coverage.report --runs $(COVERAGE_DIR) --suites "$(COVERAGE_SUITES)" \
	  --top-suites "$(foreach suite,$(COVERAGE_SUITES),$(if $(filter $(TOP),$($(suite)_TOPLEVEL)),$(suite)))" \
	  --rtl "$(RTL_FILES)" --exclusions $(COVERAGE_EXCLUSIONS) --merge-tool $(VERILATOR_COVERAGE) \
	  --line-min $(COVERAGE_LINE_MIN) --branch-min $(COVERAGE_BRANCH_MIN); status=$$?; \
	$(call took,time: coverage,$$runs_cpu); exit $$status

$(foreach suite,$(ALL_SUITES),$(eval coverage-$(suite): $(VERILATOR_BUILD_DIR)/$(call verilator_key,$(suite))/Vtop))
$(if $(filter verilator,$(SIM)),$(foreach suite,$(ALL_SUITES),$(eval suite-$(suite): $(VERILATOR_BUILD_DIR)/$(call verilator_key,$(suite))/Vtop)))

# a shared suite's run is also its test run
$(COVERAGE_RUNS): coverage-%:
	@mkdir -p $(COVERAGE_DIR)/$*
	@rm -f $(COVERAGE_DIR)/$*/results.xml $(COVERAGE_DIR)/$*/rc
	@echo "$(if $(filter $*,$(SHARED_SUITES)),test and coverage,coverage): $* on Verilator"
	@start=$$(date +%s); $(call verilator_run,$*,$(COVERAGE_DIR)/$*); \
	$(call took,$(if $(filter $*,$(SHARED_SUITES)),test and coverage,coverage): $* took)

.PHONY: coverage coverage-runs $(COVERAGE_RUNS)
