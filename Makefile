VARIANT ?= cpu
BUILD ?= build
JOBS ?= 2
MUTANT_JOBS ?= 4

RTL_LIST_cpu := rtl/svl2_cpu.f
RTL_LIST_io := rtl/svl2_io.f
RTL_LIST := $(RTL_LIST_$(VARIANT))
VARIANTS := cpu io

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

export TMPDIR ?= /tmp

# unit, top-level and mutant builds share one compiler cache, keyed on paths below the tree
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
endif

.PHONY: all ci test-all lint lint-verilator lint-slang elab test unit model coverage synth pnr mutants formal clean help

all: lint elab test

help:
	@echo "make lint | elab | test [VARIANT=cpu|io] | unit | ci | model | coverage | synth | pnr | mutants"

ci:
	@start=$$(date +%s); \
	rm -rf $(BUILD)/coverage; \
	$(MAKE) --no-print-directory lint && \
	$(MAKE) --no-print-directory -j2 elab && \
	$(MAKE) --no-print-directory coverage-unit UNIT_PARALLEL=4 JOBS=2 || exit 1; \
	echo "ci before the top-level tests: $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-test JOBS=4; status=$$?; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=4 || status=1; \
	echo "ci: $$(( $$(date +%s) - start )) s"; \
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/test_summary.log; exit $$status

# both builds' lists run side by side, each into its own log, then one closing line for both
test-all:
	@mkdir -p $(BUILD)
	@status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory test VARIANT=io > $(BUILD)/test_io.log 2>&1 & io_pid=$$!; \
	$(MAKE) --no-print-directory test VARIANT=cpu > $(BUILD)/test_cpu.log 2>&1 || status=1; \
	wait $$io_pid || status=1; \
	passed=0; failed=0; \
	for v in cpu io; do \
	  echo "top-level tests, $$v build"; cat $(BUILD)/test_$$v.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/test_$$v.log | tail -1); \
	  if [ -z "$$line" ]; then echo "no result line from the $$v tests"; status=1; continue; fi; \
	  passed=$$((passed + $$(echo "$$line" | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo "$$line" | cut -d' ' -f3))); \
	done; \
	echo "top-level tests: $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test_summary.log; exit $$status

lint: lint-verilator lint-slang

lint-verilator:
	@for v in $(VARIANTS); do \
	  echo "lint verilator $$v"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/svl2_$$v.f \
	    --top-module svl2_top -Mdir $(BUILD)/lint/$$v || exit 1; \
	done

lint-slang:
	@for v in $(VARIANTS); do \
	  echo "lint slang $$v"; \
	  $(SLANG) -q -f rtl/svl2_$$v.f --top svl2_top || exit 1; \
	done

elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab yosys $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- rtl/svl2_$*.f

test:
	$(PYTHON) dv/run_tests.py --variant $(VARIANT) --build $(BUILD)/dv --jobs $(JOBS)

unit:
	@true

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard model/model.mk)
include $(wildcard syn/syn.mk)
include $(wildcard formal/formal.mk)
include $(wildcard dv/coverage/coverage.mk)

clean:
	rm -rf $(BUILD)
