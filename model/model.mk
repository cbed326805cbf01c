# Murphi models of the coherence protocol and the tag pipe, checked with rumur.
# Included from the top Makefile and run from the repository root.

BUILD ?= build
MODEL_DIR := $(BUILD)/model
MODEL_SRC := model
MODEL_TIME_LIMIT ?= 300
MODEL_THREADS ?= 2
RUMUR ?= rumur
MODEL_CC ?= cc
RUMUR_FLAGS := --threads $(MODEL_THREADS) --deadlock-detection stuck \
  --set-capacity 2147483648 --colour off
MODEL_CFLAGS := -O2 -mcx16

# each variant changes constants of its model; the grep fails if one is missing
MODEL_RUNS := svl2_protocol svl2_protocol_io svl2_pipe svl2_pipe_mshr1 \
  svl2_pipe_wait2 svl2_pipe_victim
MODEL_BINS := $(addprefix $(MODEL_DIR)/,$(MODEL_RUNS))

.PHONY: model $(addprefix model-run-,$(MODEL_RUNS))
.NOTPARALLEL: model

model: $(addprefix model-run-,$(MODEL_RUNS))

$(MODEL_DIR):
	mkdir -p $@

$(MODEL_DIR)/svl2_protocol.m: $(MODEL_SRC)/svl2_protocol.m | $(MODEL_DIR)
	cp $< $@

$(MODEL_DIR)/svl2_protocol_io.m: $(MODEL_SRC)/svl2_protocol.m | $(MODEL_DIR)
	sed -e 's/^  CoreCount: 2;$$/  CoreCount: 1;/' \
	    -e 's/^  IoEnable: false;$$/  IoEnable: true;/' \
	    -e 's/^  GrantCount: 1;$$/  GrantCount: 2;/' $< > $@
	grep -c -E '^  (CoreCount: 1|IoEnable: true|GrantCount: 2);$$' $@ | grep -qx 3

$(MODEL_DIR)/svl2_pipe.m: $(MODEL_SRC)/svl2_pipe.m | $(MODEL_DIR)
	cp $< $@

$(MODEL_DIR)/svl2_pipe_mshr1.m: $(MODEL_SRC)/svl2_pipe.m | $(MODEL_DIR)
	sed -e 's/^  MshrCount: 2;$$/  MshrCount: 1;/' $< > $@
	grep -qx '  MshrCount: 1;' $@

$(MODEL_DIR)/svl2_pipe_wait2.m: $(MODEL_SRC)/svl2_pipe.m | $(MODEL_DIR)
	sed -e 's/^  WaitCount: 1;$$/  WaitCount: 2;/' $< > $@
	grep -qx '  WaitCount: 2;' $@

$(MODEL_DIR)/svl2_pipe_victim.m: $(MODEL_SRC)/svl2_pipe.m | $(MODEL_DIR)
	sed -e 's/^  CoreCount: 2;$$/  CoreCount: 1;/' \
	    -e 's/^  LineCount: 2;$$/  LineCount: 3;/' $< > $@
	grep -c -E '^  (CoreCount: 1|LineCount: 3);$$' $@ | grep -qx 2

$(MODEL_BINS:=.c): $(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BINS): $(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# a run fails on any error, deadlock, unreached cover or time-out
$(addprefix model-run-,$(MODEL_RUNS)): model-run-%: $(MODEL_DIR)/%
	@start=$$(date +%s); \
	timeout $(MODEL_TIME_LIMIT) $< > $(MODEL_DIR)/$*.log 2>&1; \
	status=$$?; \
	finish=$$(date +%s); \
	echo "$*: $$((finish - start)) s, exit $$status"; \
	grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(MODEL_DIR)/$*.log || true; \
	if [ $$status -eq 124 ]; then echo "$*: time limit of $(MODEL_TIME_LIMIT) s reached"; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$*.log; then \
	  grep -E -A4 'error trace for|not hit' $(MODEL_DIR)/$*.log | head -20; \
	  echo "$*: FAILED, log in $(MODEL_DIR)/$*.log"; \
	  exit 1; \
	fi
