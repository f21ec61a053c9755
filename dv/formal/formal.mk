# proofs: each <name>.sby in dv/formal runs in its own folder below $(FORMAL_DIR)
FORMAL_DIR := $(abspath $(BUILD))/formal
# the unbounded counter proof takes several minutes of solver time, so CI runs the bounded one and
# FORMAL_LONG=1 adds it
FORMAL_LONG_PROOFS := ery_stats_unbounded
FORMAL_PROOFS := $(filter-out $(if $(FORMAL_LONG),,$(FORMAL_LONG_PROOFS)), \
  $(basename $(notdir $(sort $(wildcard dv/formal/*.sby)))))
FORMAL_RUNS := $(addprefix formal-,$(FORMAL_PROOFS))
FORMAL_WALL_S ?= 900

.PHONY: formal $(FORMAL_RUNS)

formal:
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "formal: no proofs in dv/formal"; exit 1; }
	@start=$$(date +%s); $(MAKE) --no-print-directory -k $(FORMAL_RUNS); \
	$(PYTHON) dv/formal/summary.py $(FORMAL_DIR) $(FORMAL_PROOFS); status=$$?; \
	$(call took,time: formal); exit $$status

# abc hangs where TMPDIR is a long path, so the proofs run with /tmp
$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*.log
	@echo "formal: $*"
	@cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_WALL_S) sby -f -d $(FORMAL_DIR)/$* $*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1; echo $$? > $(FORMAL_DIR)/$*.rc
