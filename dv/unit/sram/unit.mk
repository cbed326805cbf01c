UNIT_SRAM_DIR := $(BUILD)/unit/sram
UNIT_SRAM_RTL := rtl/svl2_sram_sp.sv rtl/svl2_sram_1r1w.sv
UNIT_SRAM_MACROS := $(wildcard rtl/asap7/*.sv)
UNIT_SRAM_SEEDS ?= 1 2
UNIT_SRAM_CYCLES ?= 4000
# behavioural arrays, and the macro tiling of the layout flow
UNIT_SRAM_FORMS ?= behavioural asap7
# both forms build at once on half the jobs each
UNIT_SRAM_FORM_JOBS := $(shell echo $$(( ($(JOBS) + 1) / 2 )))
# the runs take well under a second, so the model is compiled without optimization and the
# macros stay separate classes instead of one inlined copy per tile
UNIT_SRAM_MAKEFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
  $(if $(shell command -v ccache),OBJCACHE=ccache)
UNIT_SRAM_FLAGS := --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -fno-inline \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -j $(UNIT_SRAM_FORM_JOBS)

.PHONY: unit-sram
unit: unit-sram

# x values, from a macro output after a cycle without its enable and from unwritten rows, are
# random (+verilator+rand+reset+2), so that a wrong select cannot read back matching zeros
unit-sram:
	@mkdir -p $(UNIT_SRAM_DIR)
	@for f in $(UNIT_SRAM_FORMS); do \
	  case $$f in asap7) defines=+define+SVL2_ASAP7 ;; *) defines= ;; esac; \
	  ( $(VERILATOR) $(UNIT_SRAM_FLAGS) $$defines -MAKEFLAGS "$(UNIT_SRAM_MAKEFLAGS)" \
	      --top-module svl2_tb_sram -Mdir $(UNIT_SRAM_DIR)/$$f $(UNIT_SRAM_RTL) \
	      $(UNIT_SRAM_MACROS) dv/unit/sram/svl2_tb_sram.sv >$(UNIT_SRAM_DIR)/$$f.build.log 2>&1; \
	    echo $$? >$(UNIT_SRAM_DIR)/$$f.build.status ) & \
	done; \
	wait; \
	for f in $(UNIT_SRAM_FORMS); do \
	  if [ "$$(cat $(UNIT_SRAM_DIR)/$$f.build.status)" != 0 ]; then \
	    cat $(UNIT_SRAM_DIR)/$$f.build.log; echo "unit-sram $$f: build FAIL"; exit 1; \
	  fi; \
	  for s in $(UNIT_SRAM_SEEDS); do \
	    $(UNIT_SRAM_DIR)/$$f/Vsvl2_tb_sram +verilator+seed+$$s +verilator+rand+reset+2 \
	      $(call unit_coverage_file,$(UNIT_SRAM_DIR)/$$f.seed$$s) \
	      +cycles=$(UNIT_SRAM_CYCLES) >$(UNIT_SRAM_DIR)/$$f.seed$$s.log 2>&1; \
	    if grep -q '^PASS' $(UNIT_SRAM_DIR)/$$f.seed$$s.log; then \
	      echo "unit-sram $$f seed $$s: pass"; \
	    else \
	      tail -n 40 $(UNIT_SRAM_DIR)/$$f.seed$$s.log; \
	      echo "unit-sram $$f seed $$s: FAIL"; exit 1; \
	    fi; \
	  done; \
	done
