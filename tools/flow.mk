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

elab: $(ELAB_RUNS)
	@echo "elab: clean at SIZE $(SIZES)"

$(ELAB_RUNS): elab-%: filelist
	@mkdir -p $(ELAB_DIR)
	@echo "elab: gatesyn lint, $(TOP) SIZE=$*"
	@$(GATESYN) lint --top $(TOP) -G SIZE=$* $(ELAB_OPTIONS) -F $(RTL_LIST) \
	  > $(ELAB_DIR)/size$*.log 2>&1 || { cat $(ELAB_DIR)/size$*.log; exit 1; }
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
COCOTB_VPI_ICARUS = $(shell cocotb-config --lib-name-path vpi icarus)

define sim_poppy
cd $(2) && env $(call cocotb_env,$(1),$(2)) \
  $(POPPY) sim --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS) --seed $(SEED) \
  $(MACRO_MODELS:%=-v $(CURDIR)/%) -F $(CURDIR)/$(RTL_LIST) $(addprefix $(CURDIR)/,$($(1)_SOURCES)) \
  --top $($(1)_TOPLEVEL) $(addprefix -G ,$($(1)_PARAMS)) \
  $(if $($(1)_RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $($(1)_RANDOM_INIT)) > sim.log 2>&1; \
  echo $$? > rc
endef
