SIM ?= poppy
GATESYN ?= gatesyn
POPPY ?= poppy
THREADS ?= $(shell nproc)

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner, regular threshold voltage, as the platform picks by default
SYNTH_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB)/fakeram*.lib $(ASAP7_LIB)/fakeregfile*.lib))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# elaboration checks: latches, loops, undriven and multiply driven nets, also in logic that nothing reads
ELAB_DIR := $(BUILD)/elab
ELAB_RUNS := $(addprefix elab-,$(SIZES))
ELAB_OPTIONS := --rules chip --no-latches --portable \
  $(MACRO_MODELS:%=--ours %) $(MACRO_NAMES:%=--blackbox %)

elab: filelist
	@start=$$(date +%s); $(MAKE) --no-print-directory $(ELAB_RUNS); status=$$?; \
	$(call took,time: elab); exit $$status
	@echo "elab: clean at SIZE $(SIZES)"

$(ELAB_RUNS): elab-%: filelist
	@mkdir -p $(ELAB_DIR)
	@echo "elab: gatesyn lint, $(TOP) SIZE=$*"
	@start=$$(date +%s); $(GATESYN) lint --top $(TOP) -G SIZE=$* $(ELAB_OPTIONS) -F $(RTL_LIST) \
	  > $(ELAB_DIR)/size$*.log 2>&1; status=$$?; \
	[ $$status = 0 ] || cat $(ELAB_DIR)/size$*.log; $(call took,elab: SIZE=$* took); exit $$status
	@grep -E '^(Warning|ERROR)' $(ELAB_DIR)/size$*.log || true

.PHONY: $(ELAB_RUNS)

# full-size synthesis at the slow corner
SYNTH_DIR := $(BUILD)/synth

synth: filelist
	@mkdir -p $(SYNTH_DIR)
	@for lib in $(SYNTH_LIBS); do [ -f $$lib ] || { echo "synth: $$lib is missing"; exit 1; }; done
	@[ -n "$(SYNTH_MACRO_LIBS)" ] || { echo "synth: no macro libraries in $(ASAP7_LIB)"; exit 1; }
	@echo "synth: gatesyn, $(TOP) SIZE=$(SYNTH_SIZE), log in $(SYNTH_DIR)/synth.log"
	@$(GATESYN) tools/synth.tcl top=$(TOP) "files=$(RTL_FILES)" params=SIZE=$(SYNTH_SIZE) \
	  "libs=$(SYNTH_LIBS)" "macro_libs=$(SYNTH_MACRO_LIBS)" "dont_use=$(SYNTH_DONT_USE)" \
	  sdc=$(SDC) out=$(SYNTH_DIR) threads=$(THREADS) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -40 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-040\]' $(SYNTH_DIR)/synth.log
	@cat $(SYNTH_DIR)/results.txt

# cocotb on Poppy: $(1) suite, $(2) its build folder
ifndef COCOTB_VPI_ICARUS
export COCOTB_VPI_ICARUS := $(shell cocotb-config --lib-name-path vpi icarus)
endif

define sim_poppy
cd $(2) && env $(call cocotb_env,$(1),$(2)) \
  $(POPPY) sim --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS) --seed $(SEED) \
  $(MACRO_MODELS:%=-v $(CURDIR)/%) -F $(CURDIR)/$(RTL_LIST) $(addprefix $(CURDIR)/,$($(1)_SOURCES)) \
  --top $($(1)_TOPLEVEL) $(addprefix -G ,$($(1)_PARAMS)) \
  $(if $($(1)_RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $($(1)_RANDOM_INIT)) > sim.log 2>&1; \
  echo $$? > rc
endef

# layout: gatesyn at the layout size with the units of pnr/units.mk kept apart, then laypnr under the
# stock flow on each unit alone, with pnr/config.mk
include pnr/units.mk
LAYPNR ?= $(shell command -v laypnr)
PNR_SIZE := 1
PNR_JOBS ?= 2
PNR_THREADS ?= 2
PNR_CONFIG := pnr/config.mk
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_SYNTH ?= $(PNR_DIR)/synth
PNR_UNIT_DIR ?= $(PNR_DIR)/units
PNR_RUNS := $(addprefix pnr-,$(PNR_UNITS))

pnr: pnr-budgets
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "pnr: no flow in $(FLOW_HOME)"; exit 1; }
	@[ -n "$(LAYPNR)" ] && [ -x "$(LAYPNR)" ] || { echo "pnr: laypnr is not on the PATH"; exit 1; }
	@echo "pnr: laypnr under $(FLOW_HOME), $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time with $(PNR_THREADS) threads each"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_RUNS); \
	echo "pnr: layouts took $$(( $$(date +%s) - start )) s"
	@$(PYTHON) pnr/check_layout.py $(PNR_UNIT_DIR) $(PNR_UNITS) --hollow $(foreach unit,$(PNR_UNITS),$(if $($(unit)_HOLLOW),$(unit)))

pnr-synth: filelist
	@mkdir -p $(PNR_SYNTH)
	@echo "pnr: gatesyn, $(TOP) SIZE=$(PNR_SIZE) with its units kept apart, log in $(PNR_SYNTH)/synth.log"
	@start=$$(date +%s); \
	$(GATESYN) tools/synth.tcl top=$(TOP) "files=$(RTL_FILES)" params=SIZE=$(PNR_SIZE) \
	  "libs=$(SYNTH_LIBS)" "macro_libs=$(SYNTH_MACRO_LIBS)" "dont_use=$(SYNTH_DONT_USE)" "keep=$(PNR_KEEP)" \
	  sdc=$(SDC) out=$(PNR_SYNTH) stages=$(PNR_SYNTH)/stages threads=$(THREADS) > $(PNR_SYNTH)/synth.log 2>&1 \
	  || { tail -40 $(PNR_SYNTH)/synth.log; exit 1; }; \
	echo "pnr: synthesis took $$(( $$(date +%s) - start )) s"
	@grep -E '^Note: \[FLOW-040\]' $(PNR_SYNTH)/synth.log

# port budgets of every unit from one flat timing run of that netlist in laypnr, at the slow corner
PNR_BUDGETS := $(PNR_DIR)/budgets
PNR_FEED ?= 250
PNR_FEED_HOLLOW ?= 550
PNR_GUARD ?= 160
PNR_LEFS := $(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef \
  $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram*.lef $(FLOW_HOME)/platforms/asap7/lef/fakeregfile*.lef))

pnr-budgets: pnr-synth
	@mkdir -p $(PNR_BUDGETS)
	@echo "pnr: port budgets, laypnr, log in $(PNR_BUDGETS)/budgets.log"
	@start=$$(date +%s); cd $(PNR_BUDGETS) && env BUDGET_NETLIST=$(PNR_SYNTH)/$(TOP).v BUDGET_TOP=$(TOP) \
	  BUDGET_SDC=$(CURDIR)/$(SDC) BUDGET_DIR=$(PNR_BUDGETS) BUDGET_FEED=$(PNR_FEED) \
	  BUDGET_FEED_HOLLOW=$(PNR_FEED_HOLLOW) BUDGET_GUARD=$(PNR_GUARD) "BUDGET_LEFS=$(PNR_LEFS)" \
	  "BUDGET_LIBS=$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)" \
	  "BUDGET_UNITS=$(foreach unit,$(PNR_UNITS),$(unit) {$($(unit)_PATH)} $(if $($(unit)_HOLLOW),1,0))" \
	  $(LAYPNR) -exit $(CURDIR)/pnr/port_budgets.tcl > budgets.log 2>&1 \
	  || { tail -20 budgets.log; exit 1; }; \
	for unit in $(PNR_UNITS); do [ -s $(PNR_BUDGETS)/$$unit.sdc ] || { echo "pnr: no budgets for $$unit"; exit 1; }; done; \
	grep '^port_budgets:' budgets.log; echo "pnr: budgets took $$(( $$(date +%s) - start )) s"

# a unit whose netlist, constraints and configuration are unchanged keeps the stages that the flow has
# finished, and any other starts afresh, because the flow is told that its inputs are old
$(PNR_RUNS): pnr-%:
	@mkdir -p $(PNR_UNIT_DIR)/$*
	@$(PYTHON) pnr/split_netlist.py $(PNR_SYNTH)/$(TOP).v $(TOP) '$($*_PATH)' $(PNR_UNIT_DIR)/$*/$*.v \
	  $(if $($*_HOLLOW),--hollow) --name-file $(PNR_UNIT_DIR)/$*/module
	@cd $(PNR_UNIT_DIR)/$* && results=results/asap7/$*/base && \
	  { cmp -s $*.v $$results/1_2_yosys.v && cmp -s $(CURDIR)/$(SDC) $$results/1_2_yosys.sdc && \
	    cmp -s $(CURDIR)/$(PNR_CONFIG) config.mk && cmp -s $(PNR_BUDGETS)/$*.sdc budgets.sdc \
	    || { rm -rf results logs reports objects flow.status && mkdir -p $$results && cp $(CURDIR)/$(PNR_CONFIG) config.mk && \
	         cp $(PNR_BUDGETS)/$*.sdc budgets.sdc && cp $*.v $$results/1_2_yosys.v && cp $(CURDIR)/$(SDC) $$results/1_2_yosys.sdc; }; }
	@echo "pnr: $*, log in $(PNR_UNIT_DIR)/$*/flow.log"
	@# the flow's own make runs its stages one after the other, as it must
	@start=$$(date +%s); results=$(PNR_UNIT_DIR)/$*/results/asap7/$*/base; \
	PORT_BUDGETS=$(PNR_UNIT_DIR)/$*/budgets.sdc \
	MAKEFLAGS= $(MAKE) --no-print-directory -C $(PNR_UNIT_DIR)/$* -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(PNR_UNIT_DIR)/$* OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS) \
	  DESIGN_NAME=$$(cat $(PNR_UNIT_DIR)/$*/module) DESIGN_NICKNAME=$* SYNTH_NETLIST_FILES=$(PNR_UNIT_DIR)/$*/$*.v \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > $(PNR_UNIT_DIR)/$*/flow.log 2>&1; \
	status=$$?; echo "$$status $$(( $$(date +%s) - start ))" > $(PNR_UNIT_DIR)/$*/flow.status; \
	[ $$status -eq 0 ] || { tail -20 $(PNR_UNIT_DIR)/$*/flow.log; echo "pnr: $* stopped after $$(( $$(date +%s) - start )) s"; exit 1; }; \
	echo "pnr: $* took $$(( $$(date +%s) - start )) s"

.PHONY: pnr pnr-synth pnr-budgets $(PNR_RUNS)

# gate-level simulation of the layout size's synthesized netlist on Poppy, from unknown register values,
# with the platform's cell models and the memory macros' simulation models
GLS_DIR := $(abspath $(BUILD))/gls
GLS_NETLIST ?= $(PNR_SYNTH)/$(TOP).v
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_RUNS := gls-reset gls-table1
gls-reset_MODULE := dv.gls.test_reset_x
gls-reset_FILTER := .
gls-table1_MODULE := dv.gls.test_table1
gls-table1_FILTER := \.Table1Test$$

# one run at a time, because each takes up to 10 GB
gls:
	@[ -f $(GLS_NETLIST) ] || { echo "gls: $(GLS_NETLIST) is missing, run make pnr first"; exit 1; }
	@$(MAKE) --no-print-directory -j 1 $(GLS_RUNS)
	@$(PYTHON) -c "$$summarize_results" $(GLS_DIR) $(GLS_RUNS)

$(GLS_RUNS): gls-%:
	@mkdir -p $(GLS_DIR)/$@
	@rm -f $(GLS_DIR)/$@/results.xml $(GLS_DIR)/$@/rc
	@echo "gls: $* on Poppy$(if $($@_RANDOM_INIT), from a random register state), log in $(GLS_DIR)/$@/sim.log"
	@start=$$(date +%s); cd $(GLS_DIR)/$@ && env COCOTB_TEST_MODULES=$($@_MODULE) "COCOTB_TEST_FILTER=$($@_FILTER)" \
	  COCOTB_TOPLEVEL=$(TOP) TOPLEVEL_LANG=verilog COCOTB_RESULTS_FILE=$(GLS_DIR)/$@/results.xml \
	  COCOTB_RANDOM_SEED=$(SEED) ERY_SIZE=$(PNR_SIZE) PYGPI_PYTHON_BIN=$(PYGPI_PYTHON_BIN) "GPI_USERS=$(GPI_USERS)" \
	  PYTHONPATH=$(CURDIR) $(POPPY) sim --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS) --seed $(SEED) -nospecify \
	  $(if $($@_RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $(TOP)) \
	  $(GLS_CELLS) $(addprefix $(CURDIR)/,$(MACRO_MODELS)) $(GLS_NETLIST) --top $(TOP) > sim.log 2>&1; \
	  echo $$? > rc; $(call took,gls: $* took)

.PHONY: gls $(GLS_RUNS)

# the routed netlists of make pnr against the RTL with eqcheck, one unit at a time (PNR_UNITS of
# pnr/units.mk): each unit's RTL module and the parameters of its instance.
# PNR_UNIT_DIR and PNR_SYNTH may name the layouts and synthesis of another build folder, which are only
# read; the checks always run in this one.
PNR_EQUIV_DIR := $(PNR_DIR)/equiv
PNR_EQUIV_BUDGET ?= 1800
PNR_EQUIV_MEMORY ?= 8
PNR_EQUIV_THREADS ?= 2
PNR_EQUIV_MODE ?= reset
PNR_EQUIV_HINTS ?= unit
PNR_EQUIV_RUNS := $(addprefix pnr-equiv-,$(PNR_UNITS))
EQUIV_CFG := CFG=ery_pkg::cfg_of($(PNR_SIZE))
regs_RTL := ery_regs $(EQUIV_CFG)
cmd_fetch_RTL := ery_cmd_fetch $(EQUIV_CFG)
cmd_parse_RTL := ery_cmd_parse $(EQUIV_CFG)
cmd_cpl_RTL := ery_cmd_cpl $(EQUIV_CFG)
read_back_RTL := ery_read_back $(EQUIV_CFG)
export_RTL := ery_export $(EQUIV_CFG)
axi_wr_arb_RTL := ery_axi_wr_arb CLIENTS=3
err_log_RTL := ery_err_log PORTS=7 LANES=2
tokens_RTL := ery_token_fifo $(EQUIV_CFG)
masks_RTL := ery_ovf_mask_fifo $(EQUIV_CFG)
admit_RTL := ery_admit $(EQUIV_CFG)
stats_RTL := ery_stats $(EQUIV_CFG) LANE=0
lane_RTL := ery_lane $(EQUIV_CFG) LANE=0
tree_RTL := ery_tree $(EQUIV_CFG) LANE=0 TREE=0
overflow_RTL := ery_overflow $(EQUIV_CFG) LANE=0 RESULT_DELAY=3*ery_pkg::cfg_of($(PNR_SIZE)).levels+5
scrub_RTL := ery_scrub $(EQUIV_CFG) LANE=0
merge_RTL := ery_merge $(EQUIV_CFG) LANE=0
tree_0_1_RTL := ery_tree $(EQUIV_CFG) LANE=0 TREE=1
tree_0_2_RTL := ery_tree $(EQUIV_CFG) LANE=0 TREE=2
tree_0_3_RTL := ery_tree $(EQUIV_CFG) LANE=0 TREE=3
tokens_1_RTL := ery_token_fifo $(EQUIV_CFG)
masks_1_RTL := ery_ovf_mask_fifo $(EQUIV_CFG)
admit_1_RTL := ery_admit $(EQUIV_CFG)
stats_1_RTL := ery_stats $(EQUIV_CFG) LANE=1
lane_1_RTL := ery_lane $(EQUIV_CFG) LANE=1
tree_1_0_RTL := ery_tree $(EQUIV_CFG) LANE=1 TREE=0
tree_1_1_RTL := ery_tree $(EQUIV_CFG) LANE=1 TREE=1
tree_1_2_RTL := ery_tree $(EQUIV_CFG) LANE=1 TREE=2
tree_1_3_RTL := ery_tree $(EQUIV_CFG) LANE=1 TREE=3
overflow_1_RTL := ery_overflow $(EQUIV_CFG) LANE=1 RESULT_DELAY=3*ery_pkg::cfg_of($(PNR_SIZE)).levels+5
scrub_1_RTL := ery_scrub $(EQUIV_CFG) LANE=1
merge_1_RTL := ery_merge $(EQUIV_CFG) LANE=1
top_RTL := ery_pce_top SIZE=$(PNR_SIZE)

# A hollow unit gets its kept instances back from synthesis. The top compares them as boxes at their pins.
# The lane's children pass type parameters, which a box cannot take, so it is proved with their
# synthesized netlists inside.
top_BOXES := ery_regs ery_cmd_fetch ery_cmd_parse ery_cmd_cpl ery_read_back ery_export ery_axi_wr_arb \
  ery_err_log ery_token_fifo ery_ovf_mask_fifo ery_admit ery_stats ery_lane ery_rst_sync
lane_REJOIN := --with-children
lane_1_REJOIN := --with-children

# The control rule finds no partner in the flat reference for a register that drives a clear, so the
# cells of the top's reset synchronizer are moved into a box of their own. The top compares it at its
# pins, and it is then proved alone against ery_rst_sync.
top_SYNC := u_rst_sync
SYNC_BOX := ery_rst_sync_routed

pnr-equiv:
	@[ -n "$(PNR_UNITS)" ] || { echo "pnr-equiv: no units to check"; exit 1; }
	@mkdir -p $(PNR_EQUIV_DIR)
	@$(MAKE) --no-print-directory -k -j 1 $(PNR_EQUIV_RUNS); \
	status=0; for unit in $(PNR_UNITS); do \
	  result=$$(cat $(PNR_EQUIV_DIR)/$$unit.status 2>/dev/null || echo "no result"); \
	  echo "pnr-equiv: $$unit $$result"; case "$$result" in "exit 0 "*) ;; *) status=1;; esac; \
	done; exit $$status

$(PNR_EQUIV_RUNS): pnr-equiv-%:
	@rm -f $(PNR_EQUIV_DIR)/$*.status
	@[ -n "$($*_RTL)" ] || { echo "pnr-equiv: $* names no RTL module"; exit 1; }
	@results=$(PNR_UNIT_DIR)/$*/results/asap7/$*/base; \
	[ -f $$results/6_final.v ] || { echo "pnr-equiv: $$results/6_final.v is missing, run make pnr first"; exit 1; }; \
	case "$$(cat $(PNR_UNIT_DIR)/$*/flow.status 2>/dev/null)" in "0 "*) ;; \
	  *) echo "pnr-equiv: the layout in $(PNR_UNIT_DIR)/$* did not finish (flow.status)"; exit 1;; esac; \
	netlist=$$results/6_final.v; mkdir -p $(PNR_EQUIV_DIR)/$*; \
	if [ -n "$($*_HOLLOW)" ]; then \
	  $(PYTHON) pnr/rejoin_netlist.py $(PNR_SYNTH)/$(TOP).v $(TOP) '$($*_PATH)' $$netlist \
	    $(PNR_EQUIV_DIR)/$*/rejoined.v $($*_REJOIN) || exit 1; \
	  netlist=$(PNR_EQUIV_DIR)/$*/rejoined.v; \
	fi; \
	if [ -n "$($*_SYNC)" ]; then \
	  $(PYTHON) pnr/box_netlist.py $$netlist $$(cat $(PNR_UNIT_DIR)/$*/module)__own $($*_SYNC) $(SYNC_BOX) \
	    $(PNR_EQUIV_DIR)/$*/boxed.v $(PNR_EQUIV_DIR)/$*/sync.v --ports clk rst_n_in copy_q rst_n_out || exit 1; \
	  netlist=$(PNR_EQUIV_DIR)/$*/boxed.v; \
	fi; \
	echo "pnr-equiv: $*, eqcheck of $$netlist against $(firstword $($*_RTL)), log in $(PNR_EQUIV_DIR)/$*.log"; \
	start=$$(date +%s); \
	tools/pnr_equiv.sh $(foreach param,$(wordlist 2,$(words $($*_RTL)),$($*_RTL)),-G '$(param)') $(addprefix -b ,$($*_BOXES)) \
	  -n $$(cat $(PNR_UNIT_DIR)/$*/module) -m $(PNR_EQUIV_MODE) -w $(PNR_EQUIV_BUDGET) -M $(PNR_EQUIV_MEMORY) \
	  -j $(PNR_EQUIV_THREADS) $(if $($*_SYNC),-a) $(firstword $($*_RTL)) $$netlist $(PNR_EQUIV_HINTS) \
	  $(PNR_EQUIV_DIR)/$*/run > $(PNR_EQUIV_DIR)/$*.log 2>&1; status=$$?; \
	grep -E 'Verdict' $(PNR_EQUIV_DIR)/$*.log | cut -c1-300 || tail -5 $(PNR_EQUIV_DIR)/$*.log; \
	if [ -n "$($*_SYNC)" ] && [ $$status -eq 0 ]; then \
	  copies=$$(sed -n 's/^ *output \[\([0-9]*\):0\] rst_n_out;/\1/p' $(PNR_EQUIV_DIR)/$*/sync.v); \
	  echo "pnr-equiv: $*, eqcheck of its reset synchronizer, log in $(PNR_EQUIV_DIR)/$*_sync.log"; \
	  tools/pnr_equiv.sh -G COPIES=$$((copies + 1)) -n $(SYNC_BOX) -r rst_n_in -m $(PNR_EQUIV_MODE) -w $(PNR_EQUIV_BUDGET) \
	    -M $(PNR_EQUIV_MEMORY) -j $(PNR_EQUIV_THREADS) ery_rst_sync $(PNR_EQUIV_DIR)/$*/sync.v - $(PNR_EQUIV_DIR)/$*/sync_run \
	    > $(PNR_EQUIV_DIR)/$*_sync.log 2>&1; status=$$?; \
	  grep -E 'Verdict' $(PNR_EQUIV_DIR)/$*_sync.log | cut -c1-300 || tail -5 $(PNR_EQUIV_DIR)/$*_sync.log; \
	fi; \
	echo "exit $$status after $$(( $$(date +%s) - start )) s" > $(PNR_EQUIV_DIR)/$*.status; \
	exit $$status

.PHONY: pnr-equiv $(PNR_EQUIV_RUNS)

# one timing run of the reduced top assembled from the routed units of make pnr, in laypnr at every corner of
# pnr/config.mk. PNR_UNIT_DIR and PNR_SYNTH may name another build folder, which is only read, and
# PNR_STA_SDC the SDC that the units were laid out with. PNR_STA_CLOCK=ideal puts the clock edge at every
# register in place of the units' own trees.
PNR_STA_CLOCK ?= propagated
PNR_STA_DIR := $(PNR_DIR)/sta_$(PNR_STA_CLOCK)
PNR_STA_SDC ?= $(SDC)
PNR_STA_WIRE_LOAD ?= 10
PNR_STA_PARASITICS ?= 1
PNR_STA_THREADS ?= 2

pnr-sta:
	@[ -f $(PNR_SYNTH)/$(TOP).v ] || { echo "pnr-sta: $(PNR_SYNTH)/$(TOP).v is missing, run make pnr-synth first"; exit 1; }
	@[ -n "$(LAYPNR)" ] && [ -x "$(LAYPNR)" ] || { echo "pnr-sta: laypnr is not on the PATH"; exit 1; }
	@rm -rf $(PNR_STA_DIR) && mkdir -p $(PNR_STA_DIR)
	@status=0; for unit in $(PNR_UNITS); do \
	  sdc=$(PNR_UNIT_DIR)/$$unit/results/asap7/$$unit/base/1_2_yosys.sdc; \
	  if [ -f $$sdc ] && ! cmp -s $$sdc $(PNR_STA_SDC); then \
	    echo "pnr-sta: $$unit was laid out with another SDC than $(PNR_STA_SDC)"; status=1; fi; \
	done; exit $$status
	@echo "pnr-sta: the reduced top from the layouts in $(PNR_UNIT_DIR), nets between units with $(PNR_STA_WIRE_LOAD) fF"
	@start=$$(date +%s); $(PYTHON) pnr/assemble_netlist.py $(PNR_SYNTH)/$(TOP).v $(TOP) $(PNR_UNIT_DIR) $(PNR_STA_DIR) \
	  $(foreach unit,$(PNR_UNITS),'$(unit)=$($(unit)_PATH)') --hollow $(foreach unit,$(PNR_UNITS),$(if $($(unit)_HOLLOW),$(unit))) \
	  --wire-cap $(PNR_STA_WIRE_LOAD) $(if $(filter 0,$(PNR_STA_PARASITICS)),--no-parasitics); status=$$?; \
	echo "pnr-sta: assembly took $$(( $$(date +%s) - start )) s"; exit $$status
	@MAKEFLAGS= $(MAKE) --no-print-directory -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(PNR_STA_DIR) print-CORNERS print-WC_LIB_FILES print-BC_LIB_FILES \
	  | sed -n 's/^\([A-Z_]*\): \(.*\)$$/export \1="\2"/p' > $(PNR_STA_DIR)/libraries.sh
	@[ $$(wc -l < $(PNR_STA_DIR)/libraries.sh) = 3 ] || { echo "pnr-sta: no corners or libraries from $(PNR_CONFIG)"; exit 1; }
	@echo "pnr-sta: laypnr, one corner at a time, logs and reports in $(PNR_STA_DIR)"
	@. $(PNR_STA_DIR)/libraries.sh && status=0; for corner in $$CORNERS; do \
	  CORNER=$$corner ASSEMBLY_DIR=$(PNR_STA_DIR) REPORTS_DIR=$(PNR_STA_DIR)/reports \
	  ASSEMBLY_PARASITICS=$(PNR_STA_PARASITICS) ASSEMBLY_CLOCK=$(PNR_STA_CLOCK) DESIGN_NAME=$(TOP) SDC_FILE=$(abspath $(PNR_STA_SDC)) \
	  /usr/bin/time -f "pnr-sta: $$corner took %e s (%U s of CPU), %M kB at its peak" -o $(PNR_STA_DIR)/time_$$corner.txt \
	  $(LAYPNR) -threads $(PNR_STA_THREADS) -no_init -exit pnr/assembled_timing.tcl > $(PNR_STA_DIR)/timing_$$corner.log 2>&1; \
	  result=$$?; cat $(PNR_STA_DIR)/reports/summary_$$corner.txt 2>/dev/null || tail -20 $(PNR_STA_DIR)/timing_$$corner.log; \
	  grep -m 3 '^Error' $(PNR_STA_DIR)/timing_$$corner.log; tail -1 $(PNR_STA_DIR)/time_$$corner.txt; \
	  [ $$result -eq 0 ] || status=1; \
	done; \
	[ $$status -eq 0 ] && echo "pnr-sta: no negative slack" || { echo "pnr-sta: failed"; exit 1; }

.PHONY: pnr-sta
