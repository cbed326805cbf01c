# Murphi models of the coherence protocol and the tag pipe, checked with rumur.
# Included from the top Makefile and run from the repository root.

BUILD ?= build
MODEL_DIR := $(BUILD)/model
MODEL_SRC := model
MODEL_TIME_LIMIT ?= 300
MODEL_THREADS ?= 2
MODEL_MEMORY_KB ?= 4000000
RUMUR ?= rumur
MODEL_CC ?= cc
RUMUR_FLAGS := --threads $(MODEL_THREADS) --deadlock-detection stuck \
  --set-capacity 2147483648 --colour off
MODEL_CFLAGS := -O2 -mcx16

# each run is a model with some of its constants changed; the check fails if one is missing
MODEL_RUNS := svl2_protocol_clean_unique svl2_protocol_evict svl2_protocol_drop \
  svl2_protocol_clean_unique_evict \
  svl2_protocol_io svl2_protocol_cmo svl2_protocol_cmo_cores svl2_protocol_cmo_io \
  svl2_pipe svl2_pipe_mshr1 svl2_pipe_wait2 svl2_pipe_victim
MODEL_BINS := $(addprefix $(MODEL_DIR)/,$(MODEL_RUNS))

MODEL_FROM_svl2_protocol_clean_unique := svl2_protocol
MODEL_SET_svl2_protocol_clean_unique := EvictEnable:false DropEnable:false
MODEL_FROM_svl2_protocol_evict := svl2_protocol
MODEL_SET_svl2_protocol_evict := CleanUniqueEnable:false DropEnable:false
MODEL_FROM_svl2_protocol_drop := svl2_protocol
MODEL_SET_svl2_protocol_drop := CleanUniqueEnable:false EvictEnable:false
MODEL_FROM_svl2_protocol_clean_unique_evict := svl2_protocol
MODEL_SET_svl2_protocol_clean_unique_evict := DropEnable:false ReadUniqueEnable:false
MODEL_FROM_svl2_protocol_io := svl2_protocol
MODEL_SET_svl2_protocol_io := CoreCount:1 IoEnable:true GrantCount:2
MODEL_FROM_svl2_protocol_cmo := svl2_protocol
MODEL_SET_svl2_protocol_cmo := CoreCount:1 CmoEnable:true
MODEL_FROM_svl2_protocol_cmo_cores := svl2_protocol
MODEL_SET_svl2_protocol_cmo_cores := CoreCount:3 LineCount:1 CmoEnable:true CmoByWayEnable:false
MODEL_FROM_svl2_protocol_cmo_io := svl2_protocol
MODEL_SET_svl2_protocol_cmo_io := CoreCount:1 LineCount:1 IoEnable:true GrantCount:2 CmoEnable:true
MODEL_FROM_svl2_pipe := svl2_pipe
MODEL_SET_svl2_pipe :=
MODEL_FROM_svl2_pipe_mshr1 := svl2_pipe
MODEL_SET_svl2_pipe_mshr1 := MshrCount:1
MODEL_FROM_svl2_pipe_wait2 := svl2_pipe
MODEL_SET_svl2_pipe_wait2 := WaitCount:2
MODEL_FROM_svl2_pipe_victim := svl2_pipe
MODEL_SET_svl2_pipe_victim := CoreCount:1 LineCount:3

.PHONY: model model-faults $(addprefix model-run-,$(MODEL_RUNS))
.NOTPARALLEL: model

model: $(addprefix model-run-,$(MODEL_RUNS))

$(MODEL_DIR):
	mkdir -p $@

define model_variant
$(MODEL_DIR)/$(1).m: $(MODEL_SRC)/$(MODEL_FROM_$(1)).m $(MODEL_SRC)/model.mk | $(MODEL_DIR)
	sed -e '' $(foreach s,$(MODEL_SET_$(1)),-e 's/^  $(word 1,$(subst :, ,$(s))): .*;$$$$/  $(subst :,: ,$(s));/') $$< > $$@
	$(foreach s,$(MODEL_SET_$(1)),grep -qx '  $(subst :,: ,$(s));' $$@ &&) true
endef
$(foreach r,$(MODEL_RUNS),$(eval $(call model_variant,$(r))))

$(MODEL_BINS:=.c): $(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BINS): $(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# a run fails on any error, deadlock, unreached cover, time-out or lack of memory
$(addprefix model-run-,$(MODEL_RUNS)): model-run-%: $(MODEL_DIR)/%
	@start=$$(date +%s); \
	( ulimit -v $(MODEL_MEMORY_KB); timeout $(MODEL_TIME_LIMIT) $< ) > $(MODEL_DIR)/$*.log 2>&1; \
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

# each planted fault of model/faults.tsv is applied to a copy of its run's model and must fail it
MODEL_FAULT_RUNS := $(sort $(shell cut -f2 $(MODEL_SRC)/faults.tsv | tail -n +2))

model-faults: $(addprefix $(MODEL_DIR)/,$(addsuffix .m,$(MODEL_FAULT_RUNS)))
	python3 $(MODEL_SRC)/faults.py --table $(MODEL_SRC)/faults.tsv --model-dir $(MODEL_DIR) \
	  --rumur $(RUMUR) --rumur-flags "$(RUMUR_FLAGS)" --cc $(MODEL_CC) --cflags "$(MODEL_CFLAGS)" \
	  --time-limit $(MODEL_TIME_LIMIT) --memory-kb $(MODEL_MEMORY_KB)
