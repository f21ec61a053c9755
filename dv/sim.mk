SEED ?= 1

# suites: <name>_MODULE (a Python module below the repository), <name>_TOPLEVEL, <name>_PARAMS of the
# toplevel, <name>_SOURCES of the testbench, and <name>_RANDOM_INIT, a module whose registers start from
# random values

# a long suite runs as parts side by side, each a list of test classes, and the last part takes every test
# that no other part names; the suite itself runs them all in one process
PARTED_SUITES := top stats_top write_errors

top_PARTS := top_1 top_2 top_3 top_4
top_1_TESTS := StampWrapTest
top_2_TESTS := RegisterResetTest RegisterAccessTest Table1Test RandomAclTest RandomFirewallTest RandomIpChainTest \
  UpdatesUnderTrafficTest
top_3_TESTS := ValidationTest ReadValidationTest OverflowPairTest ErrorResultsTest TreeMoveTest \
  LeafSplitUnderTrafficTest LeafDoubleErrorTest FetchBusErrorTest ResetHandshakeTest BackpressureTest \
  MidTrafficResetTest SaturatedUpdatesTest

stats_top_PARTS := stats_top_1 stats_top_2 stats_top_3
stats_top_1_TESTS := FlushSweepTieTest FlushStallTest PrescalePhaseTest SweepRestartTest
stats_top_2_TESTS := FlushHeldRecordTest FlushIssuedRecordTest SweepResetTest FlushPartialSweepTest \
  CounterForwardDeepTest

write_errors_PARTS := write_errors_1 write_errors_2
write_errors_1_TESTS := ExportWriteErrorTest MixedWriteErrorTest

SUITES := $(top_PARTS) top_full update profile protect $(stats_top_PARTS) regs regs_full readback cmd_parse cmd_fetch cmd_cpl leaf_stage ram stats stats_full export axi_wr_arb err_log admit scrub overflow overflow_full ovf_mask_fifo overflow_top read_back cover $(write_errors_PARTS)

top_MODULE := dv.tests.test_top
top_TOPLEVEL := ery_pce_top
top_PARAMS := SIZE=1
top_RANDOM_INIT := ery_pce_top

empty :=
space := $(empty) $(empty)
comma := ,
test_alternatives = $(subst $(space),|,$(strip $(1)))

top_full_MODULE := dv.tests.test_top_full
top_full_TOPLEVEL := ery_pce_top
top_full_PARAMS := SIZE=0
top_full_RANDOM_INIT := ery_pce_top

update_MODULE := dv.tests.test_update
update_TOPLEVEL := ery_pce_top
update_PARAMS := SIZE=1
update_RANDOM_INIT := ery_pce_top

profile_MODULE := dv.tests.test_profile
profile_TOPLEVEL := ery_pce_top
profile_PARAMS := SIZE=1
profile_RANDOM_INIT := ery_pce_top

protect_MODULE := dv.tests.test_protect
protect_TOPLEVEL := ery_pce_top
protect_PARAMS := SIZE=1
protect_RANDOM_INIT := ery_pce_top

stats_top_MODULE := dv.tests.test_stats_top
stats_top_TOPLEVEL := ery_pce_top
stats_top_PARAMS := SIZE=1
stats_top_RANDOM_INIT := ery_pce_top

regs_MODULE := dv.tests.test_regs
regs_TOPLEVEL := ery_pce_top
regs_PARAMS := SIZE=1
regs_RANDOM_INIT := ery_pce_top

regs_full_MODULE := dv.tests.test_regs_full
regs_full_TOPLEVEL := ery_pce_top
regs_full_PARAMS := SIZE=0
regs_full_RANDOM_INIT := ery_pce_top

overflow_top_MODULE := dv.tests.test_overflow
overflow_top_TOPLEVEL := ery_pce_top
overflow_top_PARAMS := SIZE=1
overflow_top_RANDOM_INIT := ery_pce_top

cover_MODULE := dv.tests.test_cover
cover_TOPLEVEL := ery_pce_top
cover_PARAMS := SIZE=1
cover_RANDOM_INIT := ery_pce_top

readback_MODULE := dv.tests.test_read
readback_TOPLEVEL := ery_pce_top
readback_PARAMS := SIZE=1
readback_RANDOM_INIT := ery_pce_top

write_errors_MODULE := dv.tests.test_write_errors
write_errors_TOPLEVEL := ery_pce_top
write_errors_PARAMS := SIZE=1
write_errors_RANDOM_INIT := ery_pce_top

SUITES += profile_random
profile_random_MODULE := dv.tests.test_profile_random
profile_random_TOPLEVEL := ery_pce_top
profile_random_PARAMS := SIZE=1
profile_random_RANDOM_INIT := ery_pce_top

SUITES += soak
soak_MODULE := dv.tests.test_soak
soak_TOPLEVEL := ery_pce_top
soak_PARAMS := SIZE=1
soak_RANDOM_INIT := ery_pce_top

cmd_parse_MODULE := dv.unit.test_cmd_parse
cmd_parse_TOPLEVEL := ery_cmd_parse_tb
cmd_parse_PARAMS := SIZE=1
cmd_parse_SOURCES := dv/unit/ery_cmd_parse_tb.sv

cmd_fetch_MODULE := dv.unit.test_cmd_fetch
cmd_fetch_TOPLEVEL := ery_cmd_fetch_tb
cmd_fetch_PARAMS := SIZE=1
cmd_fetch_SOURCES := dv/unit/ery_cmd_fetch_tb.sv

cmd_cpl_MODULE := dv.unit.test_cmd_cpl
cmd_cpl_TOPLEVEL := ery_cmd_cpl_tb
cmd_cpl_PARAMS := SIZE=1
cmd_cpl_SOURCES := dv/unit/ery_cmd_cpl_tb.sv

leaf_stage_MODULE := dv.unit.test_leaf_stage
leaf_stage_TOPLEVEL := ery_leaf_stage_tb
leaf_stage_PARAMS := SIZE=1
leaf_stage_SOURCES := dv/unit/ery_leaf_stage_tb.sv

stats_MODULE := dv.unit.test_stats
stats_TOPLEVEL := ery_stats_tb
stats_PARAMS := SIZE=1
stats_SOURCES := dv/unit/ery_stats_tb.sv

stats_full_MODULE := dv.unit.test_stats
stats_full_TOPLEVEL := ery_stats_tb
stats_full_PARAMS := SIZE=0
stats_full_SOURCES := dv/unit/ery_stats_tb.sv

export_MODULE := dv.unit.test_export
export_TOPLEVEL := ery_export_tb
export_PARAMS := SIZE=1
export_SOURCES := dv/unit/ery_export_tb.sv

axi_wr_arb_MODULE := dv.unit.test_axi_wr_arb
axi_wr_arb_TOPLEVEL := ery_axi_wr_arb_tb
axi_wr_arb_PARAMS := SIZE=1
axi_wr_arb_SOURCES := dv/unit/ery_axi_wr_arb_tb.sv

ram_MODULE := dv.unit.test_ram
ram_TOPLEVEL := ery_ram_tb
ram_PARAMS := SIZE=1
ram_SOURCES := dv/unit/ery_ram_tb.sv

err_log_MODULE := dv.unit.test_err_log
err_log_TOPLEVEL := ery_err_log_tb
err_log_SOURCES := dv/unit/ery_err_log_tb.sv

admit_MODULE := dv.unit.test_admit
admit_TOPLEVEL := ery_admit_tb
admit_PARAMS := SIZE=1
admit_SOURCES := dv/unit/ery_admit_tb.sv

scrub_MODULE := dv.unit.test_scrub
scrub_TOPLEVEL := ery_scrub_lane_tb
scrub_PARAMS := SIZE=1
scrub_SOURCES := dv/unit/ery_scrub_lane_tb.sv

ovf_mask_fifo_MODULE := dv.unit.test_ovf_mask_fifo
ovf_mask_fifo_TOPLEVEL := ery_ovf_mask_fifo_tb
ovf_mask_fifo_PARAMS := SIZE=1
ovf_mask_fifo_SOURCES := dv/unit/ery_ovf_mask_fifo_tb.sv

overflow_MODULE := dv.unit.test_overflow
overflow_TOPLEVEL := ery_overflow_tb
overflow_PARAMS := SIZE=1
overflow_SOURCES := dv/unit/ery_overflow_tb.sv

overflow_full_MODULE := dv.unit.test_overflow
overflow_full_TOPLEVEL := ery_overflow_tb
overflow_full_PARAMS := SIZE=0
overflow_full_SOURCES := dv/unit/ery_overflow_tb.sv

read_back_MODULE := dv.unit.test_read_back
read_back_TOPLEVEL := ery_read_back_tb
read_back_PARAMS := SIZE=1
read_back_SOURCES := dv/unit/ery_read_back_tb.sv

# parts of the long suites
$(foreach suite,$(PARTED_SUITES),$(foreach part,$($(suite)_PARTS),\
  $(foreach item,MODULE TOPLEVEL PARAMS RANDOM_INIT SOURCES,$(eval $(part)_$(item) := $($(suite)_$(item))))))
$(foreach suite,$(PARTED_SUITES),\
  $(foreach part,$(filter-out $(lastword $($(suite)_PARTS)),$($(suite)_PARTS)),\
    $(eval $(part)_FILTER := \.($(call test_alternatives,$($(part)_TESTS)))$$$$))\
  $(eval $(lastword $($(suite)_PARTS))_FILTER := ^(?!.*\.($(call test_alternatives,$(foreach part,$($(suite)_PARTS),$($(part)_TESTS))))$$$$)))

# concurrent forms of the proved properties, bound into every suite and into the whole form of each parted one
SVA_BINDS := $(sort $(wildcard dv/formal/*_sva.sv))
$(foreach suite,$(SUITES) $(PARTED_SUITES),$(eval $(suite)_SOURCES += $(SVA_BINDS)))

TEST_FOLDERS := dv/tests dv/unit
TESTS ?= $(SUITES)
SIM_DIR := $(abspath $(BUILD))/test/$(SIM)

# cocotb's paths are asked for once per run and reach the sub-makes and the mutant copies through the
# environment, because every call of cocotb-config starts a Python interpreter
ifndef PYGPI_PYTHON_BIN
export PYGPI_PYTHON_BIN := $(shell cocotb-config --python-bin)
endif
ifndef GPI_USERS
export GPI_USERS := $(shell cocotb-config --libpython);$(shell cocotb-config --pygpi-entry-point)
endif

# $(1) suite, $(2) its build folder; the parameters are also given to the testbench as ERY_<name>
define cocotb_env
COCOTB_TEST_MODULES=$($(1)_MODULE) COCOTB_TOPLEVEL=$($(1)_TOPLEVEL) TOPLEVEL_LANG=verilog \
COCOTB_RESULTS_FILE=$(2)/results.xml COCOTB_RANDOM_SEED=$(SEED) $(addprefix ERY_,$($(1)_PARAMS)) \
$(if $($(1)_FILTER),'COCOTB_TEST_FILTER=$($(1)_FILTER)') ERY_COVERAGE_FILE=$(2)/cover_points.yml \
PYGPI_PYTHON_BIN=$(PYGPI_PYTHON_BIN) "GPI_USERS=$(GPI_USERS)" PYTHONPATH=$(CURDIR)
endef

# Verilator runs a build shared by every suite of the same toplevel and parameters (dv/coverage.mk)
define sim_verilator
$(call verilator_run,$(1),$(2))
endef

ifeq ($(value sim_$(SIM)),)
$(error SIM=$(SIM): no such simulator in tools/flow.mk or dv/sim.mk)
endif

# the parted suites stay suites of their own for single runs and the mutant rows that name their tests
ALL_SUITES := $(sort $(SUITES) $(PARTED_SUITES) $(TESTS))
SUITE_RUNS := $(addprefix suite-,$(ALL_SUITES))

# The reduced top-level suites run once in make test, on the Verilator build with coverage on, and that run
# gives both their results and their coverage (dv/coverage.mk). The full-size ones stay on $(SIM), because the
# C++ compile of the full-size top's Verilator model did not finish in an hour.
FULL_SIZE_TOP_SUITES := $(foreach suite,$(ALL_SUITES),$(if $(filter $(TOP),$($(suite)_TOPLEVEL)),$(if $(filter SIZE=0,$($(suite)_PARAMS)),$(suite))))
SHARED_SUITES := $(filter-out $(FULL_SIZE_TOP_SUITES),$(foreach suite,$(ALL_SUITES),$(if $(filter $(TOP),$($(suite)_TOPLEVEL)),$(suite))))
test_run = $(if $(filter $(1),$(SHARED_SUITES)),coverage-$(1),suite-$(1))
test_folder = $(if $(filter $(1),$(SHARED_SUITES)),$(COVERAGE_DIR),$(SIM_DIR))/$(1)

# the exit code is kept beside the results, because a simulator may exit 0 on a failed test or report a
# failed assertion only in its exit code
test: filelist
	@[ -n "$(TESTS)" ] || { echo "test: no suites registered in dv/sim.mk"; exit 1; }
	@status=0; for file in $(TEST_FOLDERS:%=%/test_*.py); do \
	  [ -e "$$file" ] || continue; \
	  module=$$(echo $${file%.py} | tr / .); \
	  case " $(foreach suite,$(SUITES),$($(suite)_MODULE)) " in *" $$module "*) ;; \
	    *) echo "test: $$file belongs to no suite in dv/sim.mk"; status=1;; esac; \
	done; exit $$status
	@status=0; $(foreach suite,$(PARTED_SUITES),\
	for name in $(foreach part,$($(suite)_PARTS),$($(part)_TESTS)); do \
	  grep -qE "^class $$name[^A-Za-z0-9_]" $(subst .,/,$($(suite)_MODULE)).py || { echo "test: $$name is no test of $($(suite)_MODULE)"; status=1; }; \
	done; \
	for name in $$(echo $(foreach part,$($(suite)_PARTS),$($(part)_TESTS)) | tr ' ' '\n' | sort | uniq -d); do \
	  echo "test: $$name is named by more than one part of $(suite)"; status=1; \
	done;) exit $$status
	@start=$$(date +%s); $(MAKE) --no-print-directory $(foreach suite,$(TESTS),$(call test_run,$(suite))) \
	  && $(PYTHON) -c "$$summarize_results" / $(foreach suite,$(TESTS),$(call test_folder,$(suite))); status=$$?; \
	$(call took,time: test); exit $$status

# the suites that make test runs on Verilator, here on $(SIM); run before a release
RELEASE_TOP_SUITES := $(filter $(SHARED_SUITES),$(SUITES))

release-top: filelist
	@start=$$(date +%s); $(MAKE) --no-print-directory $(addprefix suite-,$(RELEASE_TOP_SUITES)) \
	  && $(PYTHON) -c "$$summarize_results" $(SIM_DIR) $(RELEASE_TOP_SUITES); status=$$?; \
	$(call took,time: release-top); exit $$status

$(SUITE_RUNS): suite-%:
	@[ -n "$($*_MODULE)" ] && [ -n "$($*_TOPLEVEL)" ] || { echo "test: suite $* lacks a module or toplevel"; exit 1; }
	@[ -f $(subst .,/,$($*_MODULE)).py ] || { echo "test: $(subst .,/,$($*_MODULE)).py is missing"; exit 1; }
	@mkdir -p $(SIM_DIR)/$*
	@rm -f $(SIM_DIR)/$*/results.xml $(SIM_DIR)/$*/rc
	@echo "suite-$* on $(SIM)" > $(SIM_DIR)/$*/how
	@echo "test: $* on $(SIM)"
	@start=$$(date +%s); $(call sim_$(SIM),$*,$(SIM_DIR)/$*); $(call took,test: $* on $(SIM) took)

.PHONY: release-top $(SUITE_RUNS)

define summarize_results
import sys
from pathlib import Path
from xml.etree import ElementTree

# a suite given as an absolute path stands for its own folder
root = Path(sys.argv[1])
passed = failed = skipped = 0
for suite in sys.argv[2:]:
    folder = root / suite
    rc_file = folder / "rc"
    rc = rc_file.read_text().strip() if rc_file.exists() else "none"
    results = folder / "results.xml"
    cases = list(ElementTree.parse(results).iter("testcase")) if results.exists() else []
    bad = []
    good = 0
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            bad.append(case.get("name"))
        elif case.find("skipped") is not None:
            skipped += 1
        else:
            good += 1
    problems = ["failed: " + ", ".join(bad)] if bad else []
    if not results.exists():
        problems.append("no results.xml")
    elif not cases:
        problems.append("no test ran")
    if rc != "0":
        problems.append("simulator exit code " + rc)
    # a failed assertion names no test, so every test of the suite counts as failed
    if problems and not bad:
        failed += max(good, 1)
    else:
        passed += good
        failed += len(bad)
    state = "FAIL " + "; ".join(problems) if problems else "ok"
    print(f"test: {folder.name:24s} {len(cases):3d} tests  {state}  ({folder / 'sim.log'})")
print(f"test: {passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
sys.exit(1 if failed or not passed else 0)
endef
export summarize_results
