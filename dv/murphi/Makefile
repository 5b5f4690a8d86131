# Murphi models of the read ownership protocol

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../..)
BUILD := $(ROOT)/build/murphi
MODELS := read_ownership pbuf_pipeline
TIME_LIMIT := 300

CC := gcc
CFLAGS := -O2 -mcx16
LDLIBS := -lpthread

.PHONY: all clean $(MODELS:%=run-%)
.SECONDARY:

all: $(MODELS:%=run-%)

# Generate and compile each verifier
$(BUILD)/%.c: %.m | $(BUILD)
	rumur --quiet --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

$(BUILD):
	mkdir -p $@

# Run each verifier, fail on any violation, report states and time
$(MODELS:%=run-%): run-%: $(BUILD)/%
	@echo "model: checking $*"
	@start=$$(date +%s.%N); \
	status=0; \
	timeout $(TIME_LIMIT) $(BUILD)/$* --colour off > $(BUILD)/$*.log 2>&1 || status=$$?; \
	end=$$(date +%s.%N); \
	seconds=$$(awk -v a=$$start -v b=$$end 'BEGIN { printf "%.1f", b - a }'); \
	grep -E 'cover .* (hit|not hit)' $(BUILD)/$*.log | sed 's/^[[:space:]]*/model: $*: /' || true; \
	states=$$(grep -oE '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$status -eq 124 ]; then \
	  echo "model: $*: FAIL, no verdict within $(TIME_LIMIT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$*.log; then \
	  sed -n '/error trace for the error/,+2p' $(BUILD)/$*.log | sed 's/^/model: $*: /'; \
	  echo "model: $*: FAIL ($$states, $$seconds s), trace in $(BUILD)/$*.log"; exit 1; \
	else \
	  echo "model: $*: PASS, $$states in $$seconds s"; \
	fi

clean:
	rm -rf $(BUILD)
