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

.PHONY: all ci lint lint-verilator lint-slang elab test unit model coverage synth pnr mutants formal clean help

all: lint elab test

help:
	@echo "make lint | elab | test [VARIANT=cpu|io] | unit | ci | model | coverage | synth | pnr | mutants"

ci: lint elab unit mutants
	$(MAKE) --no-print-directory test VARIANT=cpu
	$(MAKE) --no-print-directory test VARIANT=io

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
