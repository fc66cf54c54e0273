# Reference model: library, self-tests, cross-checks and the operating-point run

BUILD  ?= build
PYTHON ?= python3
CXX    ?= g++

MODEL_DIR      := dv/model
MODEL_BUILD    := $(BUILD)/model
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_HDR      := $(MODEL_DIR)/dsn_model.h
MODEL_SRCS     := $(wildcard $(MODEL_DIR)/dsn_*.cpp)
MODEL_OBJS     := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB      := $(MODEL_BUILD)/libdsn_model.a
MODEL_TOOLS    := $(MODEL_BUILD)/model_selftest $(MODEL_BUILD)/model_cli $(MODEL_BUILD)/model_ber

# Runs that the operating-point target sweeps
MODEL_BER_ARGS ?= --ber 4.5e-3 --bits 100000000 --seeds ber-a,ber-b,ber-c --passes 3,4 --veto 0,1,2,3

# Streams of the stream check, each of 5e7 payload bits after 60 delivered frames
MODEL_BER_STREAMS ?= 48

.PHONY: model-lib test-model model-ber model-ber-streams

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDR)
	@mkdir -p $(@D)
	$(CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_TOOLS): $(MODEL_BUILD)/%: $(MODEL_DIR)/tests/%.cpp $(MODEL_LIB) $(MODEL_HDR)
	$(CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

# Each part writes its own log; a part that exits nonzero or prints no
# closing line adds a failure to the sum
test-model: $(MODEL_BUILD)/model_selftest $(MODEL_BUILD)/model_cli
	@rc=0; \
	$(MODEL_BUILD)/model_selftest > $(MODEL_BUILD)/selftest.log 2>&1 || rc=1; \
	cat $(MODEL_BUILD)/selftest.log; \
	$(PYTHON) dv/scripts/crosscheck.py --model $(MODEL_BUILD)/model_cli > $(MODEL_BUILD)/crosscheck.log 2>&1 || rc=1; \
	cat $(MODEL_BUILD)/crosscheck.log; \
	for log in selftest crosscheck; do \
	  tail -n 1 $(MODEL_BUILD)/$$log.log | grep -E '^[0-9]+ passed, [0-9]+ failed$$' \
	    || echo "0 passed, 1 failed"; \
	done | awk -v rc=$$rc '{ p += $$1; f += $$3 } END { if (rc && !f) f = 1; printf "%d passed, %d failed\n", p, f; exit f ? 1 : 0 }'

model-ber: $(MODEL_BUILD)/model_ber
	$(MODEL_BUILD)/model_ber $(MODEL_BER_ARGS)

# Register defaults (P = 4, VETO_PASSES = 2) over named streams s1 to sN. Any payload
# bit error after the warm-up fails the target. G_MAX=N overrides the model's value.
model-ber-streams: $(MODEL_BUILD)/model_ber
	$(MODEL_BUILD)/model_ber --ber 4.5e-3 --bits 50000000 --warmup 60 --streams $(MODEL_BER_STREAMS) \
	  --passes 4 --veto 2 --target 4,2 $(if $(G_MAX),--gmax $(G_MAX))
