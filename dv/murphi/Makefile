BUILD ?= ../../build/murphi
RUMUR ?= rumur
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16
MODELS := token_protocol stats_rmw ovf_protocol

.PHONY: all tools $(MODELS)

all: $(MODELS)

tools:
	@command -v $(RUMUR) > /dev/null || { echo "murphi: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@command -v $(CC) > /dev/null || { echo "murphi: $(CC) not found"; exit 1; }

$(BUILD):
	mkdir -p $@

$(MODELS:%=$(BUILD)/%.c): $(BUILD)/%.c: %.m | tools $(BUILD)
	$(RUMUR) --colour off --deadlock-detection stuttering --output $@ $<

$(MODELS:%=$(BUILD)/%): $(BUILD)/%: $(BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# the verifier exits non-zero on an error, a failed invariant or a deadlock
$(MODELS): %: $(BUILD)/% tools
	@echo "murphi: $@"
	@$(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	grep -E 'size of each state|states, .* rules fired' $(BUILD)/$@.log | sed 's/^[[:space:]]*/  /'; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$@.log; then \
	  sed -n '/error trace/,$$p' $(BUILD)/$@.log | head -n 80; \
	  echo "murphi: $@ failed, log in $(BUILD)/$@.log"; \
	  exit 1; \
	fi
