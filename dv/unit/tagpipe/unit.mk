UNIT_TAGPIPE_DIR := $(BUILD)/unit/tagpipe
UNIT_TAGPIPE_RTL := rtl/svl2_pkg.sv rtl/svl2_sram_1r1w.sv rtl/svl2_repl.sv \
  rtl/svl2_tagpipe_decide.sv rtl/svl2_tagpipe_arb.sv rtl/svl2_tagpipe_admit.sv \
  rtl/svl2_tagpipe_cmd.sv rtl/svl2_tagpipe_slots.sv rtl/svl2_tagpipe.sv
UNIT_TAGPIPE_SEEDS ?= 1 2 3
UNIT_TAGPIPE_CYCLES ?= 20000
UNIT_TAGPIPE_CFGS ?= small:0 formal:1 pnr:2 full:3

.PHONY: unit-tagpipe
unit: unit-tagpipe

unit-tagpipe:
	@mkdir -p $(UNIT_TAGPIPE_DIR)
	@for c in $(UNIT_TAGPIPE_CFGS); do \
	  name=$${c%%:*}; sel=$${c##*:}; \
	  $(VERILATOR) --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    -GCfgSel=$$sel --top-module tb_tagpipe -Mdir $(UNIT_TAGPIPE_DIR)/$$name \
	    $(UNIT_TAGPIPE_RTL) dv/unit/tagpipe/tb_tagpipe.sv \
	    >$(UNIT_TAGPIPE_DIR)/$$name.build.log 2>&1 \
	    || { cat $(UNIT_TAGPIPE_DIR)/$$name.build.log; echo "unit-tagpipe $$name: build FAIL"; exit 1; }; \
	  for s in $(UNIT_TAGPIPE_SEEDS); do \
	    $(UNIT_TAGPIPE_DIR)/$$name/Vtb_tagpipe +seed=$$s +cycles=$(UNIT_TAGPIPE_CYCLES) \
	      $(call unit_coverage_file,$(UNIT_TAGPIPE_DIR)/$$name.seed$$s) \
	      >$(UNIT_TAGPIPE_DIR)/$$name.seed$$s.log 2>&1; \
	    if grep -q '^PASS' $(UNIT_TAGPIPE_DIR)/$$name.seed$$s.log; then \
	      echo "unit-tagpipe $$name seed $$s: pass"; \
	    else \
	      tail -n 30 $(UNIT_TAGPIPE_DIR)/$$name.seed$$s.log; \
	      echo "unit-tagpipe $$name seed $$s: FAIL"; exit 1; \
	    fi; \
	  done; \
	done
